UNITS += fp32_bf16_mul
fp32_bf16_mul_DUT := yr_fp32_bf16_mul
fp32_bf16_mul_C := dv/unit/fp_common/fp_ref.c
fp32_bf16_mul_SEEDS := 1 2 3
