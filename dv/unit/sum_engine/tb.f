+incdir+rtl
rtl/bcp_sum_engine.v
dv/checkers/bcp_sum_engine_sva.sv
dv/unit/sum_engine/sum_model_pkg.sv
dv/unit/sum_engine/tb.sv
