+incdir+rtl
rtl/bcp_shape_divide.v
rtl/bcp_shape_window.v
rtl/bcp_shape.v
dv/checkers/bcp_shape_sva.sv
dv/unit/shape/shape_model_pkg.sv
dv/unit/shape/tb.sv
