[options]
mode bmc
depth 14
timeout 500

[engines]
abc bmc3

[sizes]
NUM_RD_TAGS = 4
NUM_RD_CLIENTS = 3
STREAM_TAGS_MAX = 3
STREAM_TAGS_HELD = 2
AXI_DATA_W = 8
ROB_WORD_W = 32
ROB_WORDS = 64

[script]
read_slang -I rtl/include rtl/pkg/yr_pkg.sv rtl/common/yr_ram_pkg.sv rtl/common/yr_ram_1p.sv rtl/common/yr_arb_rr.sv rtl/core/yr_rd_path_issue.sv rtl/core/yr_rd_path_gather.sv rtl/core/yr_rd_path_deliver.sv rtl/core/yr_axi_attr.sv rtl/core/yr_rd_path.sv formal/rd_path/yr_rd_path_fv.sv --top yr_rd_path_fv
prep -top yr_rd_path_fv

[files]
rtl/include/yr_assert.svh rtl/include/yr_assert.svh
rtl/pkg/yr_pkg.sv rtl/pkg/yr_pkg.sv
rtl/common/yr_ram_pkg.sv rtl/common/yr_ram_pkg.sv
rtl/common/yr_ram_1p.sv rtl/common/yr_ram_1p.sv
rtl/common/yr_arb_rr.sv rtl/common/yr_arb_rr.sv
rtl/core/yr_rd_path_issue.sv rtl/core/yr_rd_path_issue.sv
rtl/core/yr_rd_path_gather.sv rtl/core/yr_rd_path_gather.sv
rtl/core/yr_rd_path_deliver.sv rtl/core/yr_rd_path_deliver.sv
rtl/core/yr_axi_attr.sv rtl/core/yr_axi_attr.sv
rtl/core/yr_rd_path.sv rtl/core/yr_rd_path.sv
formal/rd_path/yr_rd_path_fv.sv formal/rd_path/yr_rd_path_fv.sv
