+incdir+rtl/include
rtl/common/yr_fifo.sv
dv/unit/common_fifo/tb_common_fifo.sv
