+incdir+rtl
rtl/bcp_ram_1p_model.v
rtl/bcp_ram_1p.v
rtl/bcp_ram_1r1w_model.v
rtl/bcp_ram_1r1w.v
rtl/bcp_crc32_d64.v
rtl/bcp_reg_merge.v
rtl/bcp_control_axil.v
rtl/bcp_control_timing.v
rtl/bcp_control_play_lane.v
rtl/bcp_control_play.v
rtl/bcp_control_spy.v
rtl/bcp_control_playspy.v
rtl/bcp_control.v
rtl/bcp_link_rx.v
rtl/bcp_link_align_lane.v
rtl/bcp_link_align.v
rtl/bcp_tower_map_tables.v
rtl/bcp_tower_map.v
rtl/bcp_strip_map_tables.v
rtl/bcp_strip_map_select.v
rtl/bcp_strip_map.v
rtl/bcp_pileup_tables.v
rtl/bcp_pileup.v
rtl/bcp_sum_engine.v
rtl/bcp_shape_divide.v
rtl/bcp_shape_window.v
rtl/bcp_shape.v
rtl/bcp_decision_tables.v
rtl/bcp_decision.v
rtl/bcp_energy.v
rtl/bcp_rank_sort.v
rtl/bcp_object_sel.v
rtl/bcp_jet.v
rtl/bcp_out_format.v
rtl/bcp_side_align_sched.v
rtl/bcp_side_align.v
rtl/bcp_side_merge.v
rtl/bcp_readout_pipe_fifo.v
rtl/bcp_readout_pipe_copy.v
rtl/bcp_readout_pipe_side.v
rtl/bcp_readout_pipe.v
rtl/bcp_derand_tower_store.v
rtl/bcp_derand_format.v
rtl/bcp_derand.v
rtl/bcp_top.v
