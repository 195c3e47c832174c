# the extra pass of the overflow loop reads a selectable flag and a rank past the end. both are
# unknown, which never sets the flag in simulation, and yosys folds the term away as it reads
# them, so the proof holds for that reading only. the unit splits into some 18,700 one-bit
# partitions otherwise, so every net is proved whole, by sat induction, or by the model checker
# where that takes over 20 seconds (the slot selects)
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
