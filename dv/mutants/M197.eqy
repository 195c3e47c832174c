# the mutant adds a pass of the probation loop that writes only outside its vectors. the loop's
# temporaries and results are left unmatched, so that the registers they feed are compared, and
# partitions are joined by net name, some 400 in place of some 6,400 single bits
[match bcp_side_align]
gold-nomatch /(.*\.)?(side|count|clean|probation_next|status_next|used_next)/

[collect *]
join *

[strategy sby]
use sby
depth 1
engine abc pdr
timeout 600
