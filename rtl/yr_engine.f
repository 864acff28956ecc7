+incdir+rtl/include
rtl/pkg/yr_pkg.sv
rtl/pkg/yr_fp_pkg.sv
rtl/pkg/yr_regs_pkg.sv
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
rtl/common/yr_arb_prio.sv
rtl/common/yr_arb_rr.sv
rtl/common/yr_fifo.sv
rtl/common/yr_ram_1p.sv
rtl/common/yr_ram_1p_macro.sv
rtl/common/yr_ram_1r1w.sv
rtl/common/yr_ram_1r1w_macro.sv
rtl/common/yr_rst_sync.sv
rtl/common/yr_skid.sv
rtl/fp/yr_fp32_add.sv
rtl/fp/yr_fp32_bf16_mul.sv
rtl/fp/yr_fp32_max.sv
rtl/fp/yr_fp32_mul.sv
rtl/fp/yr_fp32_to_bf16.sv
rtl/fp/yr_fp_bf16_mul.sv
rtl/fp/yr_fp_exp2.sv
rtl/fp/yr_fp_exp2_table.sv
rtl/fp/yr_fp_recip.sv
rtl/fp/yr_fp_recip_table.sv
rtl/core/yr_adder_tree.sv
rtl/core/yr_axi_attr.sv
rtl/core/yr_axi_wr.sv
rtl/core/yr_bt_cache.sv
rtl/core/yr_bt_cache_tags.sv
rtl/core/yr_bt_cache_wb.sv
rtl/core/yr_count_share.sv
rtl/core/yr_cpl.sv
rtl/core/yr_ctx_acc_store.sv
rtl/core/yr_ctx_ram.sv
rtl/core/yr_ctx_stat_store.sv
rtl/core/yr_engine.sv
rtl/core/yr_fork_cow.sv
rtl/core/yr_kv_fetch.sv
rtl/core/yr_kv_write.sv
rtl/core/yr_kv_write_ctx.sv
rtl/core/yr_kv_write_keep.sv
rtl/core/yr_kv_write_seq.sv
rtl/core/yr_kv_write_draft.sv
rtl/core/yr_kv_write_move.sv
rtl/core/yr_kv_write_path.sv
rtl/core/yr_kv_write_run.sv
rtl/core/yr_kv_write_share.sv
rtl/core/yr_out_writer.sv
rtl/core/yr_page_alloc.sv
rtl/core/yr_page_alloc_count.sv
rtl/core/yr_page_alloc_list.sv
rtl/core/yr_page_alloc_quota.sv
rtl/core/yr_page_alloc_take.sv
rtl/core/yr_pv_array.sv
rtl/core/yr_pv_array_lane.sv
rtl/core/yr_qk_array.sv
rtl/core/yr_qk_array_issue.sv
rtl/core/yr_qk_array_lane.sv
rtl/core/yr_rd_path.sv
rtl/core/yr_rd_path_deliver.sv
rtl/core/yr_rd_path_gather.sv
rtl/core/yr_rd_path_issue.sv
rtl/core/yr_regs.sv
rtl/core/yr_regs_read.sv
rtl/core/yr_regs_write.sv
rtl/core/yr_ring_fe.sv
rtl/core/yr_ring_fetch.sv
rtl/core/yr_sched.sv
rtl/core/yr_sched_issue.sv
rtl/core/yr_sched_port.sv
rtl/core/yr_sched_setup.sv
rtl/core/yr_sched_fill.sv
rtl/core/yr_sched_load.sv
rtl/core/yr_sched_spill.sv
rtl/core/yr_sched_ctx.sv
rtl/core/yr_sched_job.sv
rtl/core/yr_seq_table.sv
rtl/core/yr_softmax.sv
rtl/core/yr_tree_mask.sv
