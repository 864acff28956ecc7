UNITS += common_ram
common_ram_DUT := yr_ram_1p
common_ram_C :=
common_ram_SEEDS := 1 2 3
