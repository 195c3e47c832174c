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
read_slang --top bcp_fv_strip_map -I . bcp_strip_map_select.v bcp_strip_map_tables.v bcp_strip_map.v bcp_fv_aligned_stream.sv bcp_fv_strip_map.sv
hierarchy -top bcp_fv_strip_map
proc
flatten
opt_clean
prep -top bcp_fv_strip_map

[files]
rtl/bcp_defines.vh
rtl/bcp_strip_map_select.v
rtl/bcp_strip_map_tables.v
rtl/bcp_strip_map.v
formal/latency/bcp_fv_aligned_stream.sv
formal/latency/bcp_fv_strip_map.sv
