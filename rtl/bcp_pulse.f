+incdir+rtl
rtl/bcp_ram_1p_model.v
rtl/bcp_ram_1p.v
rtl/bcp_crc32_d64.v
rtl/bcp_control_timing.v
rtl/bcp_pulse_sample.v
rtl/bcp_pulse_filter.v
rtl/bcp_pulse_peak.v
rtl/bcp_pulse_calib.v
rtl/bcp_pulse_frame.v
rtl/bcp_pulse_control_axil.v
rtl/bcp_pulse_control_tables.v
rtl/bcp_pulse_control_spy.v
rtl/bcp_pulse_control.v
rtl/bcp_pulse_top.v
