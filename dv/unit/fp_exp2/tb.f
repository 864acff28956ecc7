+incdir+rtl/include
rtl/pkg/yr_fp_pkg.sv
dv/unit/fp_common/fp_tb_pkg.sv
rtl/fp/yr_fp_exp2_table.sv
rtl/fp/yr_fp_exp2.sv
dv/unit/fp_common/fp_harness.sv
dv/unit/fp_exp2/tb_fp_exp2.sv
