+incdir+rtl
+incdir+dv/unit/common
+incdir+dv/pulse
-f rtl/bcp_pulse.f
dv/pulse/bcp_pulse_pkg.sv
dv/pulse/tb.sv
