+incdir+rtl
+incdir+dv/top
+incdir+dv/pulse
+incdir+dv/system
-f rtl/bcp.f
rtl/bcp_pulse_sample.v
rtl/bcp_pulse_filter.v
rtl/bcp_pulse_peak.v
rtl/bcp_pulse_calib.v
rtl/bcp_pulse_frame.v
rtl/bcp_pulse_control_axil.v
rtl/bcp_pulse_control_tables.v
rtl/bcp_pulse_control_spy.v
rtl/bcp_pulse_control.v
rtl/bcp_pulse_top.v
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
dv/checkers/bcp_strip_map_sva.sv
dv/checkers/bcp_sum_engine_sva.sv
dv/checkers/bcp_tower_map_sva.sv
dv/checkers/bcp_pulse_sample_checker.sv
dv/checkers/bcp_pulse_filter_checker.sv
dv/checkers/bcp_pulse_peak_checker.sv
dv/checkers/bcp_pulse_calib_checker.sv
dv/checkers/bcp_pulse_frame_checker.sv
dv/checkers/bcp_pulse_control_checker.sv
dv/top/bcp_tb_if.sv
dv/top/bcp_tb_pkg.sv
dv/top/checkers.sv
dv/pulse/bcp_pulse_pkg.sv
dv/system/bcp_pulse_lane_if.sv
dv/system/bcp_system_pkg.sv
dv/system/tb.sv
