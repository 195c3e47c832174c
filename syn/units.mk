# blocks apart from Burnisher-CP that make synth and make pnr take as units,
# each with its own file list and constraint file
UNIT_FILES.bcp_pulse_top := rtl/bcp_pulse.f
UNIT_SDC.bcp_pulse_top   := syn/bcp_pulse.sdc

# kept hierarchy of the pulse processor in make synth
PULSE_UNITS := bcp_pulse_sample bcp_pulse_filter bcp_pulse_peak bcp_pulse_calib bcp_pulse_frame \
               bcp_pulse_control
