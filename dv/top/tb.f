+incdir+rtl
+incdir+dv/top
-f rtl/bcp.f
dv/checkers/bcp_control_sva.sv
dv/checkers/bcp_control_play_sva.sv
dv/checkers/bcp_decision_sva.sv
dv/checkers/bcp_derand_sva.sv
dv/checkers/bcp_jet_sva.sv
dv/checkers/bcp_energy_sva.sv
dv/checkers/bcp_latency_sva.sv
dv/checkers/bcp_link_align_sva.sv
dv/checkers/bcp_link_rx_sva.sv
dv/checkers/bcp_object_sel_sva.sv
dv/checkers/bcp_out_format_sva.sv
dv/checkers/bcp_pileup_sva.sv
dv/checkers/bcp_readout_pipe_sva.sv
dv/checkers/bcp_shape_sva.sv
dv/checkers/bcp_side_align_sva.sv
dv/checkers/bcp_side_merge_sva.sv
dv/checkers/bcp_strip_map_sva.sv
dv/checkers/bcp_sum_engine_sva.sv
dv/checkers/bcp_tower_map_sva.sv
dv/top/bcp_tb_if.sv
dv/top/bcp_tb_pkg.sv
dv/top/checkers.sv
dv/top/tb.sv
