+incdir+rtl
+incdir+dv/top
-f rtl/bcp.f
dv/top/bcp_tb_if.sv
dv/top/bcp_tb_pkg.sv
dv/top/checkers.sv
dv/top/tb.sv
