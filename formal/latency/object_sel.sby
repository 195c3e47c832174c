[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30
timeout 600

[engines]
prove: abc pdr
cover: smtbmc

[script]
read_slang --top bcp_fv_object_sel -I . bcp_rank_sort.v bcp_object_sel.v bcp_fv_object_sel.sv
hierarchy -top bcp_fv_object_sel
proc
flatten
opt_clean
prep -top bcp_fv_object_sel

[files]
rtl/bcp_defines.vh
rtl/bcp_rank_sort.v
rtl/bcp_object_sel.v
formal/latency/bcp_fv_object_sel.sv
