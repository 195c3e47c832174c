+incdir+rtl
rtl/bcp_ram_1p_model.v
rtl/bcp_ram_1p.v
rtl/bcp_pulse_sample.v
dv/checkers/bcp_pulse_sample_checker.sv
dv/unit/pulse_sample/tb.sv
