UNITS += fp_recip
fp_recip_DUT := yr_fp_recip
fp_recip_C := dv/unit/fp_common/fp_ref.c
fp_recip_SEEDS := 1 2 3
