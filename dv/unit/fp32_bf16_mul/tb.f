+incdir+rtl/include
rtl/pkg/yr_fp_pkg.sv
dv/unit/fp_common/fp_tb_pkg.sv
rtl/fp/yr_fp32_bf16_mul.sv
dv/unit/fp_common/fp_harness.sv
dv/unit/fp32_bf16_mul/tb_fp32_bf16_mul.sv
