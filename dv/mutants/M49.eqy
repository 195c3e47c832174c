
# both sides start from their reset state. the column sweep control, the active cuts and the row
# sum registers are left unmatched: the mutant loads the row sums after reset, and they stay
# apart until column 0 of the next crossing, which does not read them
[script]
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[match bcp_energy]
gold-nomatch read_col_reg
gold-nomatch read_sel
gold-nomatch col_valid_reg
gold-nomatch col_first_reg
gold-nomatch col_last_reg
gold-nomatch cut_active_reg
gold-nomatch row_sum_reg
gold-nomatch sweep_sat_reg
gold-nomatch hold_load
gold-nomatch weight_load
