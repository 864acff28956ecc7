// Spill and fill beside other events

module yr_sched_cover
  import yr_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic  [NUM_TENANTS-1:0] spilled_i,
    input logic  [NUM_TENANTS-1:0] in_spill_i,
    input logic  [NUM_TENANTS-1:0] job_abort_i,
    input seq_t  [NUM_TENANTS-1:0] job_seq_i,
    input lock_e [   NUM_SEQS-1:0] seq_lock_i,
    input logic                   claim_i,
    input logic                   claim_fill_i,
    input logic                   load_done_i,
    input status_e                load_status_i,
    input logic                   spill_write_error_i
);

  // Follow fills from their claim to their end
  logic filling_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q <= 1'b0;
    end else if (claim_i) begin
      filling_q <= claim_fill_i;
    end else if (load_done_i) begin
      filling_q <= 1'b0;
    end
  end

  // Keep the last state before a reset. These flops have no reset, and they start at zero
  // so that the random start state cannot count a reset that cut nothing off.
  logic spill_busy_q = 1'b0;
  logic fill_busy_q = 1'b0;

  always @(posedge clk_i) begin
    spill_busy_q <= rst_ni && (in_spill_i != '0);
    fill_busy_q  <= rst_ni && filling_q;
  end

  logic [NUM_TENANTS-1:0] drained_spilled;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      drained_spilled[t] = spilled_i[t] && seq_lock_i[job_seq_i[t]] == LOCK_DRAINING;
    end
  end

  c_free_while_spilled: cover property (@(posedge clk_i) disable iff (!rst_ni)
    drained_spilled != '0);
  c_fail_while_spilled: cover property (@(posedge clk_i) disable iff (!rst_ni)
    (job_abort_i & spilled_i) != '0);
  c_spill_write_error: cover property (@(posedge clk_i) disable iff (!rst_ni) spill_write_error_i);
  c_fill_read_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
    filling_q && load_done_i && load_status_i != ST_OK);
  c_reset_in_spill: cover property (@(posedge clk_i) !rst_ni && spill_busy_q);
  c_reset_in_fill: cover property (@(posedge clk_i) !rst_ni && fill_busy_q);

endmodule

bind yr_sched yr_sched_cover u_sched_cover (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .spilled_i          (spilled),
    .in_spill_i         (in_spill),
    .job_abort_i        (job_abort),
    .job_seq_i          (job_seq_o),
    .seq_lock_i         (seq_lock_i),
    .claim_i            (claim),
    .claim_fill_i       (claim_fill),
    .load_done_i        (load_done),
    .load_status_i      (load_status),
    .spill_write_error_i(spill_rsp_valid_i && spill_rsp_i.err)
);
