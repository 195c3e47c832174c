+incdir+rtl
+incdir+dv/unit/common
+incdir+dv/pulse
-f rtl/bcp_pulse.f
dv/checkers/bcp_pulse_sample_checker.sv
dv/checkers/bcp_pulse_filter_checker.sv
dv/checkers/bcp_pulse_peak_checker.sv
dv/checkers/bcp_pulse_calib_checker.sv
dv/checkers/bcp_pulse_frame_checker.sv
dv/checkers/bcp_pulse_control_checker.sv
dv/pulse/bcp_pulse_pkg.sv
dv/pulse/tb.sv
