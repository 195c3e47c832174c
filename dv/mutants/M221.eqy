# both sides start from reset, outside a side frame. the word index is left unmatched, so its
# reset value is compared only through the staging and side row writes it drives
[gold]
setattr -set init 4'b0000 w:side_index_reg

[gate]
setattr -set init 4'b1111 w:side_index_reg

[match bcp_readout_pipe]
gold-nomatch side_index_reg
