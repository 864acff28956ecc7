[options]
mode prove
timeout 500
depth 10

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/pkg/yr_pkg.sv rtl/common/yr_arb_prio.sv rtl/common/yr_fifo.sv rtl/common/yr_skid.sv rtl/core/yr_axi_attr.sv rtl/core/yr_axi_wr.sv formal/axi_wr/yr_axi_wr_fv.sv --top yr_axi_wr_fv
prep -top yr_axi_wr_fv

[files]
rtl/include/yr_assert.svh rtl/include/yr_assert.svh
rtl/pkg/yr_pkg.sv rtl/pkg/yr_pkg.sv
rtl/common/yr_arb_prio.sv rtl/common/yr_arb_prio.sv
rtl/common/yr_fifo.sv rtl/common/yr_fifo.sv
rtl/common/yr_skid.sv rtl/common/yr_skid.sv
rtl/core/yr_axi_attr.sv rtl/core/yr_axi_attr.sv
rtl/core/yr_axi_wr.sv rtl/core/yr_axi_wr.sv
formal/axi_wr/yr_axi_wr_fv.sv formal/axi_wr/yr_axi_wr_fv.sv
