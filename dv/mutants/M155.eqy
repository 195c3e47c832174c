
# issue_meta and meta_read are the same function of the sequencer state, and synthesis merges
# them on one side only, so a cut at issue_meta gives the meta_read partition a free input that
# the other side does not have. left unmatched, the partitions take in its logic instead
[match bcp_derand_format]
gold-nomatch issue_meta
gate-nomatch issue_meta
