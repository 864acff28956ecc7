+incdir+rtl/include
rtl/pkg/yr_pkg.sv
rtl/common/yr_fifo.sv
rtl/common/yr_skid.sv
rtl/common/yr_arb_prio.sv
rtl/core/yr_axi_attr.sv
rtl/core/yr_axi_wr.sv
dv/common/yr_tb_pkg.sv
dv/common/yr_axi_mem.sv
dv/unit/axi_wr/tb_axi_wr.sv
