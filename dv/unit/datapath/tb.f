+incdir+rtl/include
rtl/pkg/yr_pkg.sv
rtl/pkg/yr_fp_pkg.sv
rtl/common/yr_ram_pkg.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/common/yr_ram_1p_macro.sv
rtl/common/yr_ram_1r1w_macro.sv
rtl/common/yr_ram_1p.sv
rtl/common/yr_ram_1r1w.sv
rtl/common/yr_fifo.sv
rtl/common/yr_skid.sv
rtl/fp/yr_fp_bf16_mul.sv
rtl/fp/yr_fp32_bf16_mul.sv
rtl/fp/yr_fp32_add.sv
rtl/fp/yr_fp32_mul.sv
rtl/fp/yr_fp32_max.sv
rtl/fp/yr_fp32_to_bf16.sv
rtl/fp/yr_fp_exp2_table.sv
rtl/fp/yr_fp_exp2.sv
rtl/fp/yr_fp_recip_table.sv
rtl/fp/yr_fp_recip.sv
rtl/core/yr_adder_tree.sv
rtl/core/yr_ctx_ram.sv
rtl/core/yr_ctx_stat_store.sv
rtl/core/yr_ctx_acc_store.sv
rtl/core/yr_qk_array_issue.sv
rtl/core/yr_qk_array_lane.sv
rtl/core/yr_qk_array.sv
rtl/core/yr_softmax.sv
rtl/core/yr_out_writer.sv
rtl/core/yr_pv_array_lane.sv
rtl/core/yr_pv_array.sv
dv/unit/datapath/tb_datapath.sv
