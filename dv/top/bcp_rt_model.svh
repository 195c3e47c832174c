class bcp_rt_model;
endclass
