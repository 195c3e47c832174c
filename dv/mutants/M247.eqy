# both sides start from reset: the kind stages hold none, and the quotient limit and noise cut
# their own reset values. the limit, the cut and the kind stages are left unmatched, so the reset
# value of the limit is compared only through the tower it can reach, which the kind still
# holding none in that cycle sets to zero
[gold]
setattr -set init 10'b0000000000 w:g_lane*.limited_reg
setattr -set init 10'b0000000000 w:g_lane*.cut_reg
setattr -set init 8'b00000000 w:g_lane*.kind_reg

[gate]
setattr -set init 10'b1111111111 w:g_lane*.limited_reg
setattr -set init 10'b0000000000 w:g_lane*.cut_reg
setattr -set init 8'b00000000 w:g_lane*.kind_reg

[match bcp_pulse_calib]
gold-nomatch /g_lane\[\d+\]\.(limited_reg|cut_reg|cut_next|kind_reg|kind)/

[collect *]
join *
