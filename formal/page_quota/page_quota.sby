[options]
mode prove
timeout 500
depth 3

[engines]
smtbmc bitwuzla

[sizes]
NUM_TENANTS = 4
TENANT_W = 2
POOL_PAGES_W = 5

[script]
read_slang -I rtl/include rtl/pkg/yr_pkg.sv rtl/common/yr_fifo.sv rtl/core/yr_page_alloc_quota.sv formal/page_quota/yr_page_alloc_quota_fv.sv --top yr_page_alloc_quota_fv
prep -top yr_page_alloc_quota_fv

[files]
rtl/include/yr_assert.svh rtl/include/yr_assert.svh
rtl/pkg/yr_pkg.sv rtl/pkg/yr_pkg.sv
rtl/common/yr_fifo.sv rtl/common/yr_fifo.sv
rtl/core/yr_page_alloc_quota.sv rtl/core/yr_page_alloc_quota.sv
formal/page_quota/yr_page_alloc_quota_fv.sv formal/page_quota/yr_page_alloc_quota_fv.sv
