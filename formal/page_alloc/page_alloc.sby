[options]
mode bmc
depth 18
timeout 500

[engines]
abc bmc3

[sizes]
NUM_TENANTS = 4
TENANT_W = 2
PAGE_W = 2
POOL_PAGES_W = 3
NUM_FREE_LISTS = 2
LIST_W = 1
COUNT_W = 3
NUM_COUNT_LANES = 1

[script]
read_slang -I rtl/include rtl/pkg/yr_pkg.sv rtl/common/yr_ram_pkg.sv rtl/common/yr_ram_1p.sv rtl/common/yr_skid.sv rtl/common/yr_fifo.sv rtl/common/yr_arb_rr.sv rtl/core/yr_page_alloc_quota.sv rtl/core/yr_page_alloc_take.sv rtl/core/yr_page_alloc_list.sv rtl/core/yr_page_alloc_count.sv rtl/core/yr_page_alloc.sv formal/page_alloc/yr_page_alloc_fv.sv --top yr_page_alloc_fv
prep -top yr_page_alloc_fv

[files]
rtl/include/yr_assert.svh rtl/include/yr_assert.svh
rtl/pkg/yr_pkg.sv rtl/pkg/yr_pkg.sv
rtl/common/yr_ram_pkg.sv rtl/common/yr_ram_pkg.sv
rtl/common/yr_ram_1p.sv rtl/common/yr_ram_1p.sv
rtl/common/yr_skid.sv rtl/common/yr_skid.sv
rtl/common/yr_fifo.sv rtl/common/yr_fifo.sv
rtl/common/yr_arb_rr.sv rtl/common/yr_arb_rr.sv
rtl/core/yr_page_alloc_quota.sv rtl/core/yr_page_alloc_quota.sv
rtl/core/yr_page_alloc_take.sv rtl/core/yr_page_alloc_take.sv
rtl/core/yr_page_alloc_list.sv rtl/core/yr_page_alloc_list.sv
rtl/core/yr_page_alloc_count.sv rtl/core/yr_page_alloc_count.sv
rtl/core/yr_page_alloc.sv rtl/core/yr_page_alloc.sv
formal/page_alloc/yr_page_alloc_fv.sv formal/page_alloc/yr_page_alloc_fv.sv
