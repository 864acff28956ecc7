// Scheduler rules of the visit order

module yr_sched_issue_cover
  import yr_pkg::*;
#(
    parameter int unsigned DEFICIT_W = 24
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  jump_i,
    input logic                                  resume_i,
    input logic                                  hold_full_i,
    input logic [NUM_TENANTS-1:0]                backlogged_i,
    input logic [NUM_TENANTS-1:0]                fresh_i,
    input logic [NUM_TENANTS-1:0][DEFICIT_W-1:0] deficit_i
);

  // Compare each tenant's job state with the last cycle
  logic [NUM_TENANTS-1:0] backlogged_q = '0;
  logic [NUM_TENANTS-1:0] new_job;
  logic [NUM_TENANTS-1:0] deficit_kept;

  always @(posedge clk_i) backlogged_q <= rst_ni ? backlogged_i : '0;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      new_job[t] = backlogged_i[t] && !backlogged_q[t];
      deficit_kept[t] = deficit_i[t] != '0;
    end
  end

  c_jump: cover property (@(posedge clk_i) disable iff (!rst_ni) jump_i);
  c_jump_resume: cover property (@(posedge clk_i) disable iff (!rst_ni) resume_i);
  c_second_job_no_jump: cover property (@(posedge clk_i) disable iff (!rst_ni)
    (new_job & ~fresh_i) != '0);
  c_hold: cover property (@(posedge clk_i) disable iff (!rst_ni) hold_full_i);
  c_deficit_carried: cover property (@(posedge clk_i) disable iff (!rst_ni)
    (new_job & deficit_kept) != '0);

endmodule

bind yr_sched_issue yr_sched_issue_cover #(
    .DEFICIT_W(DeficitW)
) u_issue_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .jump_i      (visit_q == V_PICK && pick_valid && pick_jump),
    .resume_i    (visit_q == V_PICK && pick_valid && pick_resume),
    .hold_full_i (visit_q == V_SERVE && hold_i && !visit_over &&
                  tickets_q[cur_ctx_q] >= TicketW'(HOLD_PAGES)),
    .backlogged_i(backlogged_i),
    .fresh_i     (fresh_q),
    .deficit_i   (deficit_q)
);
