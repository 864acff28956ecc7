+incdir+rtl/include
rtl/pkg/yr_pkg.sv
rtl/common/yr_ram_pkg.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/common/yr_ram_1r1w_macro.sv
rtl/common/yr_ram_1r1w.sv
rtl/common/yr_ram_1p_macro.sv
rtl/common/yr_ram_1p.sv
rtl/core/yr_ctx_acc_store.sv
rtl/core/yr_ctx_stat_store.sv
rtl/common/yr_arb_rr.sv
rtl/core/yr_tree_mask.sv
rtl/core/yr_sched_port.sv
rtl/core/yr_sched_setup.sv
rtl/core/yr_sched_fill.sv
rtl/core/yr_sched_load.sv
rtl/core/yr_sched_spill.sv
rtl/core/yr_sched_ctx.sv
rtl/core/yr_sched_job.sv
rtl/core/yr_sched_issue.sv
rtl/core/yr_sched.sv
dv/unit/sched/tb_sched.sv
