+incdir+rtl
rtl/bcp_ram_1p_model.v
rtl/bcp_ram_1p.v
rtl/bcp_ram_1r1w_model.v
rtl/bcp_ram_1r1w.v
rtl/bcp_readout_pipe_fifo.v
rtl/bcp_readout_pipe_copy.v
rtl/bcp_readout_pipe_side.v
rtl/bcp_readout_pipe.v
dv/checkers/bcp_readout_pipe_sva.sv
dv/unit/readout_pipe/tb.sv
