+incdir+rtl/include
rtl/pkg/yr_pkg.sv
rtl/common/yr_ram_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/common/yr_ram_1r1w_macro.sv
rtl/common/yr_ram_1r1w.sv
rtl/common/yr_fifo.sv
rtl/common/yr_arb_rr.sv
rtl/core/yr_ring_fetch.sv
rtl/core/yr_ring_fe.sv
dv/unit/ring_fe/tb_ring_fe.sv
