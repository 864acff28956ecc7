+incdir+rtl/include
rtl/pkg/yr_pkg.sv
rtl/common/yr_ram_pkg.sv
rtl/macros/fakeregfile_64x64.sv
rtl/common/yr_ram_1r1w_macro.sv
rtl/common/yr_ram_1r1w.sv
rtl/common/yr_arb_rr.sv
rtl/core/yr_tree_mask.sv
rtl/core/yr_sched_port.sv
rtl/core/yr_sched_setup.sv
rtl/core/yr_sched_issue.sv
rtl/core/yr_sched.sv
dv/unit/sched/tb_sched.sv
