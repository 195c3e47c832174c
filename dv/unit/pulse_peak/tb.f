+incdir+rtl
rtl/bcp_pulse_peak.v
rtl/bcp_pulse_calib.v
dv/checkers/bcp_pulse_peak_checker.sv
dv/checkers/bcp_pulse_calib_checker.sv
dv/unit/pulse_peak/tb.sv
