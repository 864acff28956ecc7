+incdir+rtl/include
rtl/common/yr_skid.sv
dv/unit/common_skid/tb_common_skid.sv
