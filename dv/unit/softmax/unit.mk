UNITS += softmax
softmax_DUT := yr_softmax
softmax_C := dv/unit/softmax/softmax_ref.c
softmax_SEEDS := 1 2 3
