class bcp_coverage;
endclass
