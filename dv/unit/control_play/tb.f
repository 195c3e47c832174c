+incdir+rtl
+incdir+dv/unit/common
rtl/bcp_ram_1p_model.v
rtl/bcp_ram_1p.v
rtl/bcp_crc32_d64.v
rtl/bcp_reg_merge.v
rtl/bcp_control_axil.v
rtl/bcp_control_timing.v
rtl/bcp_control_play_lane.v
rtl/bcp_control_play.v
rtl/bcp_control_spy.v
rtl/bcp_control_playspy.v
rtl/bcp_control.v
dv/checkers/bcp_control_sva.sv
dv/checkers/bcp_control_play_sva.sv
dv/unit/control_play/tb.sv
