[tasks]
hold
progress
cover

[options]
# hold is unbounded; progress is a bounded check of 50 cycles
hold: mode prove
progress: mode bmc
progress: depth 50
cover: mode cover
cover: depth 34

[engines]
hold: abc pdr
progress: abc bmc3
cover: smtbmc --syn --nomem yices

[script]
read_verilog -formal -I. bcp_ram_1p_model.v bcp_ram_1p.v bcp_ram_1r1w_model.v bcp_ram_1r1w.v bcp_readout_pipe_fifo.v bcp_derand_tower_store.v bcp_derand_format.v bcp_derand.v
hold: read_verilog -sv -formal -I. -DCHECK_HOLD derand_formal.sv
progress: read_verilog -sv -formal -I. -DCHECK_PROGRESS -DSHORT_EVENTS derand_formal.sv
cover: read_verilog -sv -formal -I. -DCHECK_FIRST -DSHORT_EVENTS derand_formal.sv
hierarchy -top derand_formal
proc
# stored towers and results are free values, because no check reads them
cutpoint */t:*bcp_ram_1p* */w:acc_reg */w:s1_packed */w:group_acc_reg */w:s1_groups
flatten
opt_clean
techmap t:$shiftx
setundef -anyseq
# outside hold, every store read returns zero: slices without enabled towers, zero result, jet and side words
~hold: cutpoint -undef w:u_derand.info_rdata w:u_derand.header_rdata w:u_derand.result_rdata w:u_derand.jet_rdata w:u_derand.side_rdata
~hold: setundef -zero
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
