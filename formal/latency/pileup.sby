[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30
timeout 600

[engines]
prove: abc pdr
cover: smtbmc

[script]
read_slang --top bcp_fv_pileup -I . bcp_pileup_tables.v bcp_pileup.v bcp_fv_pileup.sv
hierarchy -top bcp_fv_pileup
proc
flatten
opt_clean
prep -top bcp_fv_pileup

[files]
rtl/bcp_defines.vh
rtl/bcp_pileup_tables.v
rtl/bcp_pileup.v
formal/latency/bcp_fv_pileup.sv
