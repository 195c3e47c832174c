
# the diagonal bits of the pair compares are never read, so they are left unmatched
[script]
splitnets w:pair_beats w:pair_beats_reg

[match bcp_rank_sort]
gold-nomatch /pair_beats(_reg)?\[(0|9|18|27|36|45|54|63)\]/
