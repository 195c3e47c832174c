+incdir+rtl
+incdir+dv/unit/common
rtl/bcp_ram_1p_model.v
rtl/bcp_ram_1p.v
rtl/bcp_sum_engine.v
rtl/bcp_decision_tables.v
rtl/bcp_decision.v
dv/checkers/bcp_sum_engine_sva.sv
dv/checkers/bcp_decision_sva.sv
dv/unit/sum_engine/sum_model_pkg.sv
dv/unit/decision/tb.sv
