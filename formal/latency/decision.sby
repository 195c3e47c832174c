[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10
timeout 600

[engines]
prove: abc pdr
cover: smtbmc

[script]
read_slang --top bcp_fv_decision -I . bcp_ram_1p_model.v bcp_ram_1p.v bcp_decision_tables.v bcp_decision.v bcp_fv_decision.sv
hierarchy -top bcp_fv_decision
proc
flatten
opt_clean
prep -top bcp_fv_decision

[files]
rtl/bcp_defines.vh
rtl/bcp_ram_1p_model.v
rtl/bcp_ram_1p.v
rtl/bcp_decision_tables.v
rtl/bcp_decision.v
formal/latency/bcp_fv_decision.sv
