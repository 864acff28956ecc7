[options]
mode prove
depth 3
timeout 500

[engines]
smtbmc bitwuzla

[sizes]
WEIGHT_W = 2
QUANTUM_W = 6
STINT_W = 8

[script]
read_slang -I rtl/include rtl/pkg/yr_pkg.sv rtl/core/yr_sched_issue.sv formal/sched_round/yr_sched_issue_fv.sv --top yr_sched_issue_fv
prep -top yr_sched_issue_fv

[files]
rtl/include/yr_assert.svh rtl/include/yr_assert.svh
rtl/pkg/yr_pkg.sv rtl/pkg/yr_pkg.sv
rtl/core/yr_sched_issue.sv rtl/core/yr_sched_issue.sv
formal/sched_round/yr_sched_issue_fv.sv formal/sched_round/yr_sched_issue_fv.sv
