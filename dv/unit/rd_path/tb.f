+incdir+rtl/include
rtl/pkg/yr_pkg.sv
rtl/common/yr_ram_pkg.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram_512x8.sv
rtl/common/yr_ram_1p_macro.sv
rtl/common/yr_ram_1p.sv
rtl/common/yr_arb_rr.sv
rtl/core/yr_axi_attr.sv
rtl/core/yr_rd_path_issue.sv
rtl/core/yr_rd_path_gather.sv
rtl/core/yr_rd_path_deliver.sv
rtl/core/yr_rd_path.sv
dv/common/yr_tb_pkg.sv
dv/common/yr_axi_mem.sv
dv/common/yr_axi_rom.sv
dv/unit/rd_path/tb_rd_path.sv
