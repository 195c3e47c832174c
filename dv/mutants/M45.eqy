
# both sides start from reset: the frame count at its own reset value and the lane on its port.
# the frame count, the source and the frame start are left unmatched, so the frame count is
# compared only through what it drives
[gold]
setattr -set init 5'b00000 w:frame_reg
setattr -set init 1'b0 w:source_reg

[gate]
setattr -set init 5'b11111 w:frame_reg
setattr -set init 1'b0 w:source_reg

[match bcp_control_play_lane]
gold-nomatch frame_reg
gold-nomatch source_reg
gold-nomatch frame_start
