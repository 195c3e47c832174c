+incdir+rtl
+incdir+dv/unit/common
rtl/bcp_ram_1r1w_model.v
rtl/bcp_ram_1r1w.v
rtl/bcp_link_align_lane.v
rtl/bcp_side_align_sched.v
rtl/bcp_side_align.v
dv/checkers/bcp_link_align_sva.sv
dv/checkers/bcp_side_align_sva.sv
dv/unit/link_align/align_model_pkg.sv
dv/unit/side_align/tb.sv
