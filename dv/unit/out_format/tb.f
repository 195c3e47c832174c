+incdir+rtl
rtl/bcp_crc32_d64.v
rtl/bcp_out_format.v
dv/checkers/bcp_out_format_sva.sv
dv/unit/out_format/tb.sv
