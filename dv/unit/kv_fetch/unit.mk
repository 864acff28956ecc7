UNITS += kv_fetch
kv_fetch_DUT := yr_kv_fetch
kv_fetch_C :=
kv_fetch_SEEDS := 1 2 3
