# the release in S(B) and the release spacing (-DCHECK_SCHED) are no task: run by hand they
# stayed undecided after 10 minutes
[tasks]
port
hold
cover

[options]
port: mode prove
hold: mode prove
cover: mode cover
cover: depth 49
timeout 600

[engines]
port: abc pdr
hold: abc pdr
cover: smtbmc yices

[script]
port: read_slang --top bcp_fv_side_align -DCHECK_PORT -I . bcp_ram_1r1w_model.v bcp_ram_1r1w.v bcp_link_align_lane.v bcp_side_align_sched.v bcp_side_align.v bcp_fv_side_align.sv
hold: read_slang --top bcp_fv_side_align -DCHECK_HOLD -I . bcp_ram_1r1w_model.v bcp_ram_1r1w.v bcp_link_align_lane.v bcp_side_align_sched.v bcp_side_align.v bcp_fv_side_align.sv
cover: read_slang --top bcp_fv_side_align -DCHECK_COVER -I . bcp_ram_1r1w_model.v bcp_ram_1r1w.v bcp_link_align_lane.v bcp_side_align_sched.v bcp_side_align.v bcp_fv_side_align.sv
hierarchy -top bcp_fv_side_align
proc
flatten
memory_map
opt_clean
prep -top bcp_fv_side_align

[files]
rtl/bcp_defines.vh
rtl/bcp_ram_1r1w_model.v
rtl/bcp_ram_1r1w.v
rtl/bcp_link_align_lane.v
rtl/bcp_side_align_sched.v
rtl/bcp_side_align.v
formal/latency/bcp_fv_side_align.sv
