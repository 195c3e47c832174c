+incdir+rtl
rtl/bcp_crc32_d64.v
rtl/bcp_pulse_frame.v
dv/checkers/bcp_pulse_frame_checker.sv
dv/unit/pulse_frame/tb.sv
