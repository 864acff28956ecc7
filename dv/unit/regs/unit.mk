UNITS += regs
regs_DUT := yr_regs
regs_C := dv/unit/regs/regs_hdr.c
regs_SEEDS := 1 2 3
