# the reciprocal table becomes logic, because the x-propagation step of the model checker takes
# no memory cell. the combinational nets of the rings are left unmatched and every net is proved
# whole, which leaves some 120 partitions from register to register. the model checker stops
# after a minute on the wide image registers, and sat induction proves those
[gold]
memory_map

[gate]
memory_map

[match bcp_pileup]
gold-nomatch /(.*\.)?(entry1|entry3|ceiling|sum_next|count_next|live|clamped|tower|product|scaled|offset_sum|raw|difference|term|unused_ring|corrected|load_active|unused_live)/

[collect *]
join *

[strategy sby]
use sby
depth 1
engine abc pdr
timeout 60

[strategy sat]
use sat
depth 2
