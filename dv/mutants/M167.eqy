# the ring entries of one bin column are the same logic, so each design may keep any of them
# as the one net, and a partition cut there can read another ring's copy as a free input.
# they stay inside the partitions of the ring registers, and the loop counters, whose last
# values no logic reads, are left out. the tables module splits into some 3,800 one-bit
# partitions otherwise, so every net is proved whole, by sat induction
[match bcp_pileup_tables]
gold-nomatch /g_ring\[\d+\]\.(ring_entry|ring_slot)/
gold-nomatch read_slot

[collect *]
join *

[strategy sat]
use sat
depth 2
