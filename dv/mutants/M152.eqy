
# the item kind and the word part of s1 start at zero on both sides. the part is left unmatched
# with the nets it feeds, and the item partition takes in the logic of the kind, so bit 1 of the
# part, which differs in the tower phase, is compared only through the group items, which only
# the strip phase issues
[gold]
setattr -set init 2'b00 w:s1_type_reg
setattr -set init 2'b00 w:s1_part_reg

[gate]
setattr -set init 2'b00 w:s1_type_reg
setattr -set init 2'b00 w:s1_part_reg

[match bcp_derand_format]
gold-nomatch /issue_(type|part)/
gold-nomatch /s1_(type_reg|part_reg|strip_word|groups|group_count)/

[partition bcp_derand_format]
amend s1_item
