rtl/common/yr_ram_pkg.sv
rtl/common/yr_fifo.sv
rtl/common/yr_skid.sv
rtl/common/yr_arb_rr.sv
rtl/common/yr_arb_prio.sv
rtl/common/yr_rst_sync.sv
rtl/common/yr_ram_1p_macro.sv
rtl/common/yr_ram_1r1w_macro.sv
rtl/common/yr_ram_1p.sv
rtl/common/yr_ram_1r1w.sv
