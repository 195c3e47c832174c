class bcp_timing_driver;
endclass
