+incdir+rtl/include
rtl/pkg/yr_fp_pkg.sv
dv/unit/fp_common/fp_tb_pkg.sv
rtl/fp/yr_fp_recip_table.sv
rtl/fp/yr_fp_recip.sv
dv/unit/fp_common/fp_harness.sv
dv/unit/fp_recip/tb_fp_recip.sv
