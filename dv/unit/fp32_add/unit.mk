UNITS += fp32_add
fp32_add_DUT := yr_fp32_add
fp32_add_C := dv/unit/fp_common/fp_ref.c
fp32_add_SEEDS := 1 2 3
