UNITS += bt_cache
bt_cache_DUT := yr_bt_cache
bt_cache_C :=
bt_cache_SEEDS := 1 2 3
