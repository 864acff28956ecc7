[options]
mode prove
timeout 500
depth 4

[engines]
smtbmc bitwuzla

[sizes]
NUM_TENANTS = 2
TENANT_W = 1
RING_IDX_W = 3

[script]
read_slang -I rtl/include rtl/pkg/yr_pkg.sv rtl/common/yr_arb_rr.sv rtl/common/yr_fifo.sv rtl/core/yr_cpl.sv formal/cpl/yr_cpl_fv.sv --top yr_cpl_fv
prep -top yr_cpl_fv

[files]
rtl/include/yr_assert.svh rtl/include/yr_assert.svh
rtl/pkg/yr_pkg.sv rtl/pkg/yr_pkg.sv
rtl/common/yr_arb_rr.sv rtl/common/yr_arb_rr.sv
rtl/common/yr_fifo.sv rtl/common/yr_fifo.sv
rtl/core/yr_cpl.sv rtl/core/yr_cpl.sv
formal/cpl/yr_cpl_fv.sv formal/cpl/yr_cpl_fv.sv
