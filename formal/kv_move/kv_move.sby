[options]
mode prove
timeout 500
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/pkg/yr_pkg.sv rtl/common/yr_ram_pkg.sv rtl/common/yr_ram_1p.sv rtl/common/yr_ram_1p_macro.sv rtl/macros/fakeram7_128x64.sv rtl/macros/fakeram7_2048x39.sv rtl/macros/fakeram7_256x256.sv rtl/macros/fakeram7_256x32.sv rtl/macros/fakeram7_64x256.sv rtl/macros/fakeram_256x128.sv rtl/macros/fakeram_256x64.sv rtl/macros/fakeram_512x8.sv rtl/macros/fakeregfile_128x64.sv rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_64x64.sv rtl/common/yr_fifo.sv rtl/common/yr_arb_rr.sv rtl/core/yr_kv_write_share.sv rtl/core/yr_kv_write_move.sv formal/kv_move/yr_kv_write_move_fv.sv --top yr_kv_write_move_fv
prep -top yr_kv_write_move_fv

[files]
rtl/include/yr_assert.svh rtl/include/yr_assert.svh
rtl/pkg/yr_pkg.sv rtl/pkg/yr_pkg.sv
rtl/common/yr_ram_pkg.sv rtl/common/yr_ram_pkg.sv
rtl/common/yr_ram_1p.sv rtl/common/yr_ram_1p.sv
rtl/common/yr_ram_1p_macro.sv rtl/common/yr_ram_1p_macro.sv
rtl/macros/fakeram7_128x64.sv rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_64x256.sv rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram_256x128.sv rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_512x8.sv rtl/macros/fakeram_512x8.sv
rtl/macros/fakeregfile_128x64.sv rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv rtl/macros/fakeregfile_64x64.sv
rtl/common/yr_fifo.sv rtl/common/yr_fifo.sv
rtl/common/yr_arb_rr.sv rtl/common/yr_arb_rr.sv
rtl/core/yr_kv_write_share.sv rtl/core/yr_kv_write_share.sv
rtl/core/yr_kv_write_move.sv rtl/core/yr_kv_write_move.sv
formal/kv_move/yr_kv_write_move_fv.sv formal/kv_move/yr_kv_write_move_fv.sv
