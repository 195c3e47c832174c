[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
timeout 600

[engines]
prove: abc pdr
cover: smtbmc

[script]
read_slang --top bcp_fv_side_merge -I . bcp_crc32_d64.v bcp_side_merge.v bcp_fv_side_merge.sv
hierarchy -top bcp_fv_side_merge
proc
flatten
opt_clean
prep -top bcp_fv_side_merge

[files]
rtl/bcp_defines.vh
rtl/bcp_crc32_d64.v
rtl/bcp_side_merge.v
formal/latency/bcp_fv_side_merge.sv
