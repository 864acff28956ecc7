+incdir+rtl/include
rtl/pkg/yr_pkg.sv
rtl/pkg/yr_fp_pkg.sv
rtl/common/yr_ram_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/common/yr_ram_1r1w_macro.sv
rtl/common/yr_ram_1r1w.sv
rtl/fp/yr_fp32_add.sv
rtl/fp/yr_fp32_mul.sv
rtl/fp/yr_fp32_max.sv
rtl/fp/yr_fp_exp2_table.sv
rtl/fp/yr_fp_exp2.sv
rtl/fp/yr_fp_recip_table.sv
rtl/fp/yr_fp_recip.sv
rtl/core/yr_adder_tree.sv
rtl/core/yr_ctx_stat_store.sv
rtl/core/yr_softmax.sv
dv/unit/softmax/tb_softmax.sv
