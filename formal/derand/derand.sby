[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read -formal -D FORMAL -I rtl bcp_defines.vh bcp_ram_1p_model.v bcp_ram_1p.v bcp_ram_1r1w_model.v bcp_ram_1r1w.v bcp_readout_pipe_fifo.v bcp_derand.v derand_formal.sv
prep -top derand_formal

[files]
rtl/bcp_defines.vh
rtl/bcp_ram_1p_model.v
rtl/bcp_ram_1p.v
rtl/bcp_ram_1r1w_model.v
rtl/bcp_ram_1r1w.v
rtl/bcp_readout_pipe_fifo.v
rtl/bcp_derand.v
formal/derand/derand_formal.sv
