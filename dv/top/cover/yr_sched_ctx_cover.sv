// Scheduler victims and takeovers

module yr_sched_ctx_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic victim_ahead_i,
    input logic victim_newcomer_i,
    input logic victim_no_page_i,
    input logic takeover_at_start_i,
    input logic takeover_in_spill_i,
    input logic fill_ahead_i,
    input logic finalize_not_spill_i
);

  c_victim_ahead: cover property (@(posedge clk_i) disable iff (!rst_ni) victim_ahead_i);
  c_victim_newcomer: cover property (@(posedge clk_i) disable iff (!rst_ni) victim_newcomer_i);
  c_victim_no_page: cover property (@(posedge clk_i) disable iff (!rst_ni) victim_no_page_i);
  c_takeover_at_start: cover property (@(posedge clk_i) disable iff (!rst_ni) takeover_at_start_i);
  c_takeover_in_spill: cover property (@(posedge clk_i) disable iff (!rst_ni) takeover_in_spill_i);
  c_fill_ahead: cover property (@(posedge clk_i) disable iff (!rst_ni) fill_ahead_i);
  c_finalize_not_spill: cover property (@(posedge clk_i) disable iff (!rst_ni)
    finalize_not_spill_i);

endmodule

bind yr_sched_ctx yr_sched_ctx_cover u_ctx_cover (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .victim_ahead_i     (spill_start_o && !victim_newcomer_q),
    .victim_newcomer_i   (spill_start_o && victim_newcomer_q),
    .victim_no_page_i    (spill_start_o && !victim_data_o),
    .takeover_at_start_i (claim_o && handover && spill_start_o),
    .takeover_in_spill_i (claim_o && handover && !spill_start_o),
    .fill_ahead_i        (claim_o && claim_fill_o && visit_ctx_valid_i),
    .finalize_not_spill_i(spill_need && victim_ok == '0 && (ctx_busy_i & issued_all_i) != '0)
);
