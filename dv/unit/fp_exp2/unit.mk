UNITS += fp_exp2
fp_exp2_DUT := yr_fp_exp2
fp_exp2_C := dv/unit/fp_common/fp_ref.c
fp_exp2_SEEDS := 1 2 3
