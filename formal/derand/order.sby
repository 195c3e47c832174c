[tasks]
prove
cover
cover_strips

[options]
# k-induction of depth 3 closes the proof, so it is unbounded
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 50
cover: vcd off
cover_strips: mode cover
cover_strips: depth 50
cover_strips: vcd off

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla
cover_strips: smtbmc bitwuzla

[script]
prove: read_slang --top derand_formal -DCHECK_ORDER -I . bcp_ram_1p_model.v bcp_ram_1p.v bcp_ram_1r1w_model.v bcp_ram_1r1w.v bcp_readout_pipe_fifo.v bcp_derand_tower_store.v bcp_derand_format.v bcp_derand.v derand_formal.sv
cover: read_slang --top derand_formal -DCHECK_COVER -I . bcp_ram_1p_model.v bcp_ram_1p.v bcp_ram_1r1w_model.v bcp_ram_1r1w.v bcp_readout_pipe_fifo.v bcp_derand_tower_store.v bcp_derand_format.v bcp_derand.v derand_formal.sv
cover_strips: read_slang --top derand_formal -DCHECK_COVER -DCOVER_STRIPS -I . bcp_ram_1p_model.v bcp_ram_1p.v bcp_ram_1r1w_model.v bcp_ram_1r1w.v bcp_readout_pipe_fifo.v bcp_derand_tower_store.v bcp_derand_format.v bcp_derand.v derand_formal.sv
hierarchy -top derand_formal
proc
# store reads return zero: slices without enabled towers, zero status, result, jet and side words
cutpoint -undef w:u_derand.tile_rdata w:u_derand.info_rdata w:u_derand.header_rdata w:u_derand.result_rdata w:u_derand.jet_rdata w:u_derand.side_rdata
# loaded from those reads before every use, so they are zero wherever they matter
cutpoint -undef w:u_derand.u_format.meta_header_reg w:u_derand.u_format.meta_status_reg w:u_derand.u_format.meta_enable_reg w:u_derand.u_format.pairs_left_reg
# the counts freed at the port are free values, so any accept can be truncated
cutpoint w:u_derand.port_free_ngroups w:u_derand.port_free_nentries
cutpoint w:u_derand.u_format.acc_reg w:u_derand.u_format.s1_packed w:u_derand.u_format.group_acc_reg w:u_derand.u_format.s1_groups
setundef -zero
flatten
opt_clean
prep -top derand_formal

[files]
rtl/bcp_defines.vh
rtl/bcp_ram_1p_model.v
rtl/bcp_ram_1p.v
rtl/bcp_ram_1r1w_model.v
rtl/bcp_ram_1r1w.v
rtl/bcp_readout_pipe_fifo.v
rtl/bcp_derand_tower_store.v
rtl/bcp_derand_format.v
rtl/bcp_derand.v
formal/derand/derand_formal.sv
