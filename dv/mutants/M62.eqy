
# both sides start from reset with no search running. the search flags are left unmatched, so
# the reset value of the released flag is compared only through the resync it can fire
[gold]
setattr -set init 1'b0 w:recovery_on_reg
setattr -set init 1'b0 w:recovery_short_reg

[gate]
setattr -set init 1'b0 w:recovery_on_reg
setattr -set init 1'b1 w:recovery_short_reg

[match bcp_control]
gold-nomatch /recovery_(on|short)_(reg|next)/
