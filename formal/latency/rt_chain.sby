[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 50
timeout 600

[engines]
prove: abc pdr
cover: smtbmc

[script]
read_slang --top bcp_fv_rt_chain -I . bcp_ram_1p_model.v bcp_ram_1p.v bcp_crc32_d64.v bcp_tower_map_tables.v bcp_tower_map.v bcp_sum_engine.v bcp_strip_map_select.v bcp_strip_map_tables.v bcp_strip_map.v bcp_pileup_tables.v bcp_pileup.v bcp_shape_divide.v bcp_shape_window.v bcp_shape.v bcp_decision_tables.v bcp_decision.v bcp_rank_sort.v bcp_object_sel.v bcp_jet.v bcp_energy.v bcp_out_format.v bcp_fv_aligned_stream.sv bcp_fv_rt_chain.sv
hierarchy -top bcp_fv_rt_chain
proc
flatten
# one bit a flop, so that a register packing a column index with data keeps only the index
simplemap t:$dff
opt_clean
prep -top bcp_fv_rt_chain

[files]
rtl/bcp_defines.vh
rtl/bcp_ram_1p_model.v
rtl/bcp_ram_1p.v
rtl/bcp_crc32_d64.v
rtl/bcp_tower_map_tables.v
rtl/bcp_tower_map.v
rtl/bcp_sum_engine.v
rtl/bcp_strip_map_select.v
rtl/bcp_strip_map_tables.v
rtl/bcp_strip_map.v
rtl/bcp_pileup_tables.v
rtl/bcp_pileup.v
rtl/bcp_shape_divide.v
rtl/bcp_shape_window.v
rtl/bcp_shape.v
rtl/bcp_decision_tables.v
rtl/bcp_decision.v
rtl/bcp_rank_sort.v
rtl/bcp_object_sel.v
rtl/bcp_jet.v
rtl/bcp_energy.v
rtl/bcp_out_format.v
formal/latency/bcp_fv_aligned_stream.sv
formal/latency/bcp_fv_rt_chain.sv
