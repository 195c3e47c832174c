[tasks]
order
spacing
cover

[options]
# k-induction of depth 3 closes the order proof, so it is unbounded
order: mode prove
order: depth 3
spacing: mode prove
cover: mode cover
cover: depth 60

[engines]
order: smtbmc yices
spacing: abc pdr
cover: smtbmc yices

[script]
order: read_slang --top align_formal -DCHECK_ORDER -I . bcp_ram_1r1w_model.v bcp_ram_1r1w.v bcp_link_align_lane.v bcp_link_align.v align_formal.sv
spacing: read_slang --top align_formal -DCHECK_SPACING -I . bcp_ram_1r1w_model.v bcp_ram_1r1w.v bcp_link_align_lane.v bcp_link_align.v align_formal.sv
cover: read_slang --top align_formal -DCHECK_COVER -I . bcp_ram_1r1w_model.v bcp_ram_1r1w.v bcp_link_align_lane.v bcp_link_align.v align_formal.sv
hierarchy -top align_formal
proc
# order and cover: the release schedule, the tag comparison and the STRIP_ENABLE shadow are free
~spacing: cutpoint w:dut.due_valid_reg w:dut.token_now w:dut.latency_change w:*.u_lane.tag_delta w:dut.strip_shadow_reg
flatten
memory_map
opt -full
opt_clean
prep -top align_formal

[files]
rtl/bcp_defines.vh
rtl/bcp_ram_1r1w_model.v
rtl/bcp_ram_1r1w.v
rtl/bcp_link_align_lane.v
rtl/bcp_link_align.v
formal/align/align_formal.sv
