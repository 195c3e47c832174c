+incdir+rtl
rtl/bcp_crc32_d64.v
rtl/bcp_side_merge.v
dv/checkers/bcp_side_merge_sva.sv
dv/unit/side_merge/tb.sv
