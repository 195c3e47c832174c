class bcp_axil_driver;
endclass
