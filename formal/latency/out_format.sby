[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20
timeout 600

[engines]
prove: abc pdr
cover: smtbmc

[script]
read_slang --top bcp_fv_out_format -I . bcp_crc32_d64.v bcp_out_format.v bcp_fv_out_format.sv
hierarchy -top bcp_fv_out_format
proc
flatten
opt_clean
prep -top bcp_fv_out_format

[files]
rtl/bcp_defines.vh
rtl/bcp_crc32_d64.v
rtl/bcp_out_format.v
formal/latency/bcp_fv_out_format.sv
