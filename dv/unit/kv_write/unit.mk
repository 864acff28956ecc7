UNITS += kv_write
kv_write_DUT := yr_kv_write
kv_write_C :=
kv_write_SEEDS := 1 2 3
