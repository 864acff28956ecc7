+incdir+rtl/include
rtl/pkg/yr_pkg.sv
rtl/pkg/yr_regs_pkg.sv
rtl/core/yr_regs_read.sv
rtl/core/yr_regs_write.sv
rtl/core/yr_regs.sv
dv/unit/regs/tb_regs.sv
