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
read_slang --top bcp_fv_sum_engine -I . bcp_sum_engine.v bcp_fv_sum_engine.sv
hierarchy -top bcp_fv_sum_engine
proc
flatten
opt_clean
prep -top bcp_fv_sum_engine

[files]
rtl/bcp_defines.vh
rtl/bcp_sum_engine.v
formal/latency/bcp_fv_sum_engine.sv
