[options]
mode prove
timeout 500
depth 10

[engines]
smtbmc bitwuzla

[sizes]
NUM_TENANTS = 4
TENANT_W = 2
NUM_SEQS = 16

[script]
read_slang -I rtl/include rtl/pkg/yr_pkg.sv rtl/core/yr_bt_cache_wb.sv formal/bt_wb/yr_bt_cache_wb_fv.sv --top yr_bt_cache_wb_fv
prep -top yr_bt_cache_wb_fv

[files]
rtl/include/yr_assert.svh rtl/include/yr_assert.svh
rtl/pkg/yr_pkg.sv rtl/pkg/yr_pkg.sv
rtl/core/yr_bt_cache_wb.sv rtl/core/yr_bt_cache_wb.sv
formal/bt_wb/yr_bt_cache_wb_fv.sv formal/bt_wb/yr_bt_cache_wb_fv.sv
