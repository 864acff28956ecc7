[options]
mode bmc
depth 12
timeout 500

[engines]
abc bmc3

[sizes]
NUM_TENANTS = 2
TENANT_W = 1
PAGE_W = 4
LIST_W = 1

[script]
read_slang -I rtl/include rtl/pkg/yr_pkg.sv rtl/common/yr_ram_pkg.sv rtl/common/yr_ram_1p.sv rtl/core/yr_page_alloc_list.sv formal/page_list/yr_page_alloc_list_fv.sv --top yr_page_alloc_list_fv
prep -top yr_page_alloc_list_fv

[files]
rtl/include/yr_assert.svh rtl/include/yr_assert.svh
rtl/pkg/yr_pkg.sv rtl/pkg/yr_pkg.sv
rtl/common/yr_ram_pkg.sv rtl/common/yr_ram_pkg.sv
rtl/common/yr_ram_1p.sv rtl/common/yr_ram_1p.sv
rtl/core/yr_page_alloc_list.sv rtl/core/yr_page_alloc_list.sv
formal/page_list/yr_page_alloc_list_fv.sv formal/page_list/yr_page_alloc_list_fv.sv
