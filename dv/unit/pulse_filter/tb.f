+incdir+rtl
rtl/bcp_pulse_filter.v
dv/checkers/bcp_pulse_filter_checker.sv
dv/unit/pulse_filter/tb.sv
