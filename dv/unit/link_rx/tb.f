+incdir+rtl
rtl/bcp_crc32_d64.v
rtl/bcp_link_rx.v
dv/checkers/bcp_link_rx_sva.sv
dv/unit/link_rx/rx_model_pkg.sv
dv/unit/link_rx/tb.sv
