[options]
mode bmc
depth 32
timeout 500

[engines]
abc bmc3

[sizes]
NUM_TENANTS = 2
TENANT_W = 1
NUM_SEQS = 4
PAGE_W = 2
LIST_W = 1
SLOT_W = 2
BLOCK_W = 3
BT_LINE_ENTRIES = 2
BT_LINES = 4
BT_WAYS = 2
BT_SETS = 2
BT_SET_W = 1
BT_LINE_IDX_W = 2
AXI_DATA_W = 16
ROB_WORD_W = 32

[script]
read_slang -I rtl/include rtl/pkg/yr_pkg.sv rtl/common/yr_ram_pkg.sv rtl/common/yr_ram_1p.sv rtl/common/yr_arb_rr.sv rtl/core/yr_bt_cache_tags.sv rtl/core/yr_bt_cache_wb.sv rtl/core/yr_bt_cache.sv formal/bt_cache/yr_bt_cache_fv.sv --top yr_bt_cache_fv
prep -top yr_bt_cache_fv
# Replace the undefined bits of out-of-range part selects, which the AIGER writer refuses
async2sync
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/yr_assert.svh rtl/include/yr_assert.svh
rtl/pkg/yr_pkg.sv rtl/pkg/yr_pkg.sv
rtl/common/yr_ram_pkg.sv rtl/common/yr_ram_pkg.sv
rtl/common/yr_ram_1p.sv rtl/common/yr_ram_1p.sv
rtl/common/yr_arb_rr.sv rtl/common/yr_arb_rr.sv
rtl/core/yr_bt_cache_tags.sv rtl/core/yr_bt_cache_tags.sv
rtl/core/yr_bt_cache_wb.sv rtl/core/yr_bt_cache_wb.sv
rtl/core/yr_bt_cache.sv rtl/core/yr_bt_cache.sv
formal/bt_cache/yr_bt_cache_fv.sv formal/bt_cache/yr_bt_cache_fv.sv
