+incdir+rtl
+incdir+dv/unit/common
rtl/bcp_pileup_tables.v
rtl/bcp_pileup.v
dv/checkers/bcp_pileup_sva.sv
dv/unit/pileup/pileup_model_pkg.sv
dv/unit/pileup/tb.sv
