UNITS += common_rst
common_rst_DUT := yr_rst_sync
common_rst_C :=
common_rst_SEEDS := 1 2 3
