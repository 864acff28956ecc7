+incdir+rtl/include
rtl/pkg/yr_pkg.sv
rtl/core/yr_regs.sv
dv/unit/regs/tb_regs.sv
