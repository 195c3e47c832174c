[tasks]
order
spacing

[options]
# order is a bounded check of 24 cycles; spacing is an unbounded proof
order: mode bmc
order: depth 24
spacing: mode prove

[engines]
order: abc bmc3
spacing: abc pdr

[script]
read_verilog -I. bcp_ram_1r1w_model.v bcp_ram_1r1w.v bcp_link_align_lane.v bcp_link_align.v
order: read_verilog -sv -formal -DCHECK_ORDER -I. align_formal.sv
spacing: read_verilog -sv -formal -DCHECK_SPACING -I. align_formal.sv
prep -top align_formal
flatten
memory_map
opt -full
opt_clean

[files]
rtl/bcp_defines.vh
rtl/bcp_ram_1r1w_model.v
rtl/bcp_ram_1r1w.v
rtl/bcp_link_align_lane.v
rtl/bcp_link_align.v
formal/align/align_formal.sv
