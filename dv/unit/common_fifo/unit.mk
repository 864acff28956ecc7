UNITS += common_fifo
common_fifo_DUT := yr_fifo
common_fifo_C :=
common_fifo_SEEDS := 1 2 3
