+incdir+rtl
+incdir+dv/unit/common
rtl/bcp_ram_1p_model.v
rtl/bcp_ram_1p.v
rtl/bcp_control_timing.v
rtl/bcp_pulse_control_axil.v
rtl/bcp_pulse_control_tables.v
rtl/bcp_pulse_control_spy.v
rtl/bcp_pulse_control.v
dv/checkers/bcp_pulse_control_checker.sv
dv/unit/pulse_control/tb.sv
