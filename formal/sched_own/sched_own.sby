[options]
mode prove
timeout 500
depth 6

[engines]
smtbmc bitwuzla

[sizes]
NUM_SEQS = 16
SEQ_W = 4
WEIGHT_W = 2
QUANTUM_W = 4
STINT_W = 4

[script]
read_slang -I rtl/include rtl/pkg/yr_pkg.sv rtl/common/yr_arb_rr.sv rtl/core/yr_sched_port.sv rtl/core/yr_sched_issue.sv rtl/core/yr_sched_job.sv rtl/core/yr_sched_ctx.sv rtl/core/yr_sched.sv formal/sched_own/yr_sched_load_free.sv formal/sched_own/yr_sched_spill_free.sv formal/sched_own/yr_sched_own_fv.sv --top yr_sched_own_fv
# Give each output of the free units one free value a cycle before the undriven bits are folded
setundef -undriven -anyseq
prep -top yr_sched_own_fv

[files]
rtl/include/yr_assert.svh rtl/include/yr_assert.svh
rtl/pkg/yr_pkg.sv rtl/pkg/yr_pkg.sv
rtl/common/yr_arb_rr.sv rtl/common/yr_arb_rr.sv
rtl/core/yr_sched_port.sv rtl/core/yr_sched_port.sv
rtl/core/yr_sched_issue.sv rtl/core/yr_sched_issue.sv
rtl/core/yr_sched_job.sv rtl/core/yr_sched_job.sv
rtl/core/yr_sched_ctx.sv rtl/core/yr_sched_ctx.sv
rtl/core/yr_sched.sv rtl/core/yr_sched.sv
formal/sched_own/yr_sched_load_free.sv formal/sched_own/yr_sched_load_free.sv
formal/sched_own/yr_sched_spill_free.sv formal/sched_own/yr_sched_spill_free.sv
formal/sched_own/yr_sched_own_fv.sv formal/sched_own/yr_sched_own_fv.sv
