UNITS += fp32_max
fp32_max_DUT := yr_fp32_max
fp32_max_C := dv/unit/fp_common/fp_ref.c
fp32_max_SEEDS := 1 2 3
