UNITS += ring_fe
ring_fe_DUT := yr_ring_fe
ring_fe_C :=
ring_fe_SEEDS := 1 2 3
