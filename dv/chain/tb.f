+incdir+rtl
+incdir+dv/top
+incdir+dv/chain
-f rtl/bcp.f
dv/top/bcp_tb_if.sv
dv/top/bcp_tb_pkg.sv
dv/chain/bcp_chain_pkg.sv
dv/chain/tb.sv
