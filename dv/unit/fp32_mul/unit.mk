UNITS += fp32_mul
fp32_mul_DUT := yr_fp32_mul
fp32_mul_C := dv/unit/fp_common/fp_ref.c
fp32_mul_SEEDS := 1 2 3
