UNITS += datapath
datapath_DUT := yr_pv_array
datapath_C := dv/unit/datapath/datapath_ref.c
datapath_SEEDS := 1 2 3
