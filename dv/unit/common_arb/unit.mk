UNITS += common_arb
common_arb_DUT := yr_arb_rr
common_arb_C :=
common_arb_SEEDS := 1 2 3
