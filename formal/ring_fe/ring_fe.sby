[options]
mode prove
timeout 500
depth 6

[engines]
smtbmc bitwuzla

[sizes]
NUM_TENANTS = 2
TENANT_W = 1
RING_IDX_W = 3
NUM_SEQS = 16
SEQ_W = 4
MAX_TABLE_SLOTS = 4
SLOT_W = 2

[script]
read_slang -I rtl/include rtl/pkg/yr_pkg.sv rtl/common/yr_arb_rr.sv rtl/common/yr_fifo.sv rtl/common/yr_ram_pkg.sv rtl/common/yr_ram_1r1w.sv rtl/core/yr_ring_fetch.sv rtl/core/yr_ring_fe.sv formal/ring_fe/yr_ring_fe_fv.sv --top yr_ring_fe_fv
prep -top yr_ring_fe_fv

[files]
rtl/include/yr_assert.svh rtl/include/yr_assert.svh
rtl/pkg/yr_pkg.sv rtl/pkg/yr_pkg.sv
rtl/common/yr_arb_rr.sv rtl/common/yr_arb_rr.sv
rtl/common/yr_fifo.sv rtl/common/yr_fifo.sv
rtl/common/yr_ram_pkg.sv rtl/common/yr_ram_pkg.sv
rtl/common/yr_ram_1r1w.sv rtl/common/yr_ram_1r1w.sv
rtl/core/yr_ring_fetch.sv rtl/core/yr_ring_fetch.sv
rtl/core/yr_ring_fe.sv rtl/core/yr_ring_fe.sv
formal/ring_fe/yr_ring_fe_fv.sv formal/ring_fe/yr_ring_fe_fv.sv
