
# both sides start from reset, with the distance to the drop limit at zero. the distance is left
# unmatched, so the partition of the drop compare takes in the counter, whose range of 0 to 537
# the model checker finds
[gold]
setattr -set init 11'd0 w:limit_rel_reg

[gate]
setattr -set init 11'd0 w:limit_rel_reg

[match bcp_side_align_sched]
gold-nomatch /limit_rel_(reg|next)/
