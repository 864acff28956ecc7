UNITS += common_skid
common_skid_DUT := yr_skid
common_skid_C :=
common_skid_SEEDS := 1 2 3
