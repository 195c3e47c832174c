+incdir+rtl
rtl/bcp_control_axil.v
rtl/bcp_control_timing.v
rtl/bcp_control.v
dv/checkers/bcp_control_sva.sv
dv/unit/control/tb.sv
