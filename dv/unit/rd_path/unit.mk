UNITS += rd_path
rd_path_DUT := yr_rd_path
rd_path_C :=
rd_path_SEEDS := 1 2 3
