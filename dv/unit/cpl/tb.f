+incdir+rtl/include
rtl/pkg/yr_pkg.sv
rtl/common/yr_fifo.sv
rtl/common/yr_arb_rr.sv
rtl/core/yr_cpl.sv
dv/unit/cpl/tb_cpl.sv
