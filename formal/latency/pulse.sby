[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 80
timeout 600

[engines]
prove: abc pdr
cover: smtbmc

[script]
prove: read_slang --top bcp_fv_pulse -I . bcp_ram_1p_model.v bcp_ram_1p.v bcp_crc32_d64.v bcp_control_timing.v bcp_pulse_sample.v bcp_pulse_filter.v bcp_pulse_peak.v bcp_pulse_calib.v bcp_pulse_frame.v bcp_pulse_control_axil.v bcp_pulse_control_tables.v bcp_pulse_control_spy.v bcp_pulse_control.v bcp_pulse_top.v bcp_fv_pulse.sv
cover: read_slang --top bcp_fv_pulse -DCOVER -I . bcp_ram_1p_model.v bcp_ram_1p.v bcp_crc32_d64.v bcp_control_timing.v bcp_pulse_sample.v bcp_pulse_filter.v bcp_pulse_peak.v bcp_pulse_calib.v bcp_pulse_frame.v bcp_pulse_control_axil.v bcp_pulse_control_tables.v bcp_pulse_control_spy.v bcp_pulse_control.v bcp_pulse_top.v bcp_fv_pulse.sv
hierarchy -top bcp_fv_pulse
proc
# towers, bunch number and marked flag reach only the data of a frame word, so they are free
cutpoint w:dut.tower_valid w:dut.tower_index w:dut.tower_data w:dut.frame_bunch w:dut.frame_marked
flatten
opt_clean
# one bit a flop and a gate, so that the wide pass line and muxes keep only the bits the checks read
simplemap t:$dff
splitcells
opt_clean
splitcells
opt_clean
prep -top bcp_fv_pulse

[files]
rtl/bcp_defines.vh
rtl/bcp_pulse_defines.vh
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
formal/latency/bcp_fv_pulse.sv
