+incdir+rtl
rtl/bcp_rank_sort.v
rtl/bcp_object_sel.v
dv/checkers/bcp_object_sel_sva.sv
dv/unit/object_sel/tb.sv
