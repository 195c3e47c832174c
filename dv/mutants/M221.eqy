# both sides start from reset, outside a side frame. the word index is left unmatched, so its
# reset value is compared only through the staged row and the row write it drives
[gold]
setattr -set init 4'b0000 w:index_reg

[gate]
setattr -set init 4'b1111 w:index_reg

[match bcp_readout_pipe_side]
gold-nomatch index_reg

[collect *]
join *
