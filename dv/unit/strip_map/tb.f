+incdir+rtl
rtl/bcp_strip_map.v
dv/unit/strip_map/strip_map_model_pkg.sv
dv/unit/strip_map/tb.sv
