UNITS += fp32_to_bf16
fp32_to_bf16_DUT := yr_fp32_to_bf16
fp32_to_bf16_C := dv/unit/fp_common/fp_ref.c
fp32_to_bf16_SEEDS := 1 2 3
