+incdir+rtl
rtl/bcp_strip_map_tables.v
rtl/bcp_strip_map_select.v
rtl/bcp_strip_map.v
dv/checkers/bcp_strip_map_sva.sv
dv/unit/strip_map/strip_map_model_pkg.sv
dv/unit/strip_map/tb.sv
