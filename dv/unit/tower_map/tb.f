+incdir+rtl
rtl/bcp_tower_map_tables.v
rtl/bcp_tower_map.v
dv/checkers/bcp_tower_map_sva.sv
dv/unit/tower_map/tower_map_model_pkg.sv
dv/unit/tower_map/tb.sv
