+incdir+rtl/include
rtl/common/yr_rst_sync.sv
dv/unit/common_rst/tb_common_rst.sv
