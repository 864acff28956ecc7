UNITS += axi_wr
axi_wr_DUT := yr_axi_wr
axi_wr_C :=
axi_wr_SEEDS := 1 2 3
