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
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/common/yr_ram_1r1w_macro.sv
rtl/common/yr_ram_1r1w.sv
rtl/common/yr_fifo.sv
rtl/common/yr_skid.sv
rtl/common/yr_arb_rr.sv
rtl/common/yr_arb_prio.sv
rtl/core/yr_axi_attr.sv
rtl/core/yr_rd_path_issue.sv
rtl/core/yr_rd_path_gather.sv
rtl/core/yr_rd_path_deliver.sv
rtl/core/yr_rd_path.sv
rtl/core/yr_axi_wr.sv
rtl/core/yr_kv_write_share.sv
rtl/core/yr_kv_write_run.sv
rtl/core/yr_kv_write_move.sv
rtl/core/yr_kv_write_path.sv
rtl/core/yr_kv_write_ctx.sv
rtl/core/yr_kv_write_keep.sv
rtl/core/yr_kv_write_seq.sv
rtl/core/yr_kv_write_draft.sv
rtl/core/yr_kv_write.sv
dv/common/yr_axi_mem.sv
dv/unit/kv_write/tb_kv_write.sv
