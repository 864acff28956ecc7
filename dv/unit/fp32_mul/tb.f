+incdir+rtl/include
rtl/pkg/yr_fp_pkg.sv
dv/unit/fp_common/fp_tb_pkg.sv
rtl/fp/yr_fp32_mul.sv
dv/unit/fp_common/fp_harness.sv
dv/unit/fp32_mul/tb_fp32_mul.sv
