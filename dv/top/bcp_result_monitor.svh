class bcp_result_monitor;
endclass
