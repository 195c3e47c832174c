# the extra rank block reads beats past the end and drives nothing, so both sides keep the same
# logic. the unit splits into some 18,700 one-bit partitions otherwise, so every net is proved
# whole, by sat induction, or by the model checker where that takes over 20 seconds (the slot
# selects)
[collect *]
join *

[strategy sat]
use sat
depth 2
timeout 20

[strategy sby]
use sby
depth 1
engine abc pdr
