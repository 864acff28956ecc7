UNITS += fp_bf16_mul
fp_bf16_mul_DUT := yr_fp_bf16_mul
fp_bf16_mul_C := dv/unit/fp_common/fp_ref.c
fp_bf16_mul_SEEDS := 1 2 3
