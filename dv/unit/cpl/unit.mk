UNITS += cpl
cpl_DUT := yr_cpl
cpl_C :=
cpl_SEEDS := 1 2 3
