class bcp_link_driver;
endclass
