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
read_slang --top bcp_fv_shape -I . bcp_shape_divide.v bcp_shape_window.v bcp_shape.v bcp_fv_shape.sv
hierarchy -top bcp_fv_shape
proc
flatten
opt_clean
prep -top bcp_fv_shape

[files]
rtl/bcp_defines.vh
rtl/bcp_shape_divide.v
rtl/bcp_shape_window.v
rtl/bcp_shape.v
formal/latency/bcp_fv_shape.sv
