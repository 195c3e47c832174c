+incdir+rtl
+incdir+dv/top
dv/top/bcp_tb_if.sv
dv/top/bcp_tb_pkg.sv
dv/top/selfcheck/tb.sv
