// Scheduler context ownership proof

module yr_sched_own_fv
  import yr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic  [  QUANTUM_W-1:0]               quantum_i,
    input logic  [    STINT_W-1:0]               stint_i,
    input logic  [NUM_TENANTS-1:0][WEIGHT_W-1:0] weight_i,
    input addr_t [NUM_TENANTS-1:0]               save_base_i,
    input logic                                  cmd_valid_i,
    input dispatch_t                             cmd_i,
    input logic  [NUM_TENANTS-1:0]               tree_pending_i,
    input lock_e [   NUM_SEQS-1:0]               seq_lock_i,
    input logic                                  upd_ready_i,
    input logic                                  rd_req_ready_i,
    input logic                                  rd_word_valid_i,
    input rd_word_t                              rd_word_i,
    input logic                                  tm_ready_i,
    input logic                                  tm_node_valid_i,
    input logic  [     NODE_W-1:0]               tm_node_i,
    input logic  [  MAX_NODES-1:0]               tm_ancestors_i,
    input logic                                  tm_done_valid_i,
    input status_e                               tm_done_status_i,
    input logic                                  scratch_ready_i,
    input logic                                  scratch_release_ready_i,
    input logic                                  scratch_rsp_valid_i,
    input scratch_rsp_t                          scratch_rsp_i,
    input logic                                  page_ready_i,
    input logic                                  page_fail_valid_i,
    input page_fail_t                            page_fail_i,
    input logic                                  ticket_done_valid_i,
    input stream_done_t                          ticket_done_i,
    input logic                                  fin_ready_i,
    input logic                                  fin_done_valid_i,
    input stream_done_t                          fin_done_i,
    input logic                                  q_wr_ready_i,
    input logic                                  mask_wr_ready_i,
    input logic                                  stat_rd_ready_i,
    input logic                                  stat_rsp_valid_i,
    input row_stat_t                             stat_rsp_i,
    input logic                                  stat_wr_ready_i,
    input logic                                  acc_rd_ready_i,
    input logic                                  acc_rsp_valid_i,
    input logic  [ ACC_ROW_BITS-1:0]             acc_rsp_i,
    input logic                                  acc_wr_ready_i,
    input logic                                  spill_req_ready_i,
    input logic                                  spill_beat_ready_i,
    input logic                                  spill_rsp_valid_i,
    input wr_rsp_t                               spill_rsp_i,
    input logic                                  retire_ready_i,
    input logic                                  done_ready_i
);
  logic cmd_ready_o;
  logic [NUM_TENANTS-1:0] has_job_o;
  logic [NUM_TENANTS-1:0] job_live_o;
  seq_t [NUM_TENANTS-1:0] job_seq_o;
  logic hold_o;
  logic upd_valid_o;
  seq_upd_t upd_o;
  logic rd_req_valid_o;
  rd_req_t rd_req_o;
  logic rd_word_ready_o;
  access_sel_t rd_req_sel_o;
  logic tm_valid_o;
  logic [NODE_CNT_W-1:0] tm_nodes_o;
  logic [MAX_NODES-1:0][7:0] tm_parents_o;
  logic tm_done_ready_o;
  logic scratch_valid_o;
  scratch_req_t scratch_o;
  logic scratch_release_valid_o;
  scratch_req_t scratch_release_o;
  logic [NUM_TENANTS-1:0] scratch_abort_o;
  logic page_valid_o;
  page_req_t page_o;
  logic fin_valid_o;
  fin_req_t fin_o;
  logic q_wr_valid_o;
  q_wr_t q_wr_o;
  logic mask_wr_valid_o;
  mask_wr_t mask_wr_o;
  logic stat_rd_valid_o;
  ctx_row_t stat_rd_o;
  logic stat_rsp_ready_o;
  logic stat_wr_valid_o;
  stat_wr_t stat_wr_o;
  logic acc_rd_valid_o;
  ctx_row_t acc_rd_o;
  logic acc_rsp_ready_o;
  logic acc_wr_valid_o;
  acc_wr_t acc_wr_o;
  logic spill_req_valid_o;
  wr_req_t spill_req_o;
  logic spill_beat_valid_o;
  wr_beat_t spill_beat_o;
  logic retire_valid_o;
  retire_t retire_o;
  logic done_valid_o;
  done_t done_o;
  logic [NUM_CONTEXTS-1:0] loading_o;
  ctx_t release_ctx_o;
  logic [MAX_ROWS-1:0] release_stat_o;
  logic [MAX_ROWS-1:0] release_acc_o;
  logic spill_event_o;
  logic fill_event_o;

  yr_sched u_dut (.*);

  // Hold reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Name the job states and the registers used below
  localparam logic [4:0] JFree = 5'd0;
  localparam logic [4:0] JCtx = 5'd1;
  localparam logic [4:0] JSetup = 5'd2;
  localparam logic [4:0] JReserve = 5'd3;
  localparam logic [4:0] JReserving = 5'd4;
  localparam logic [4:0] JStart = 5'd5;
  localparam logic [4:0] JStream = 5'd6;
  localparam logic [4:0] JSpill = 5'd7;
  localparam logic [4:0] JSpilled = 5'd8;
  localparam logic [4:0] JFill = 5'd9;
  localparam logic [4:0] JFin = 5'd10;
  localparam logic [4:0] JFinishing = 5'd11;
  localparam logic [4:0] JWritten = 5'd12;
  localparam logic [4:0] JDone = 5'd20;
  localparam logic [4:0] JDrain = 5'd13;
  localparam logic [4:0] JLock = 5'd14;
  localparam logic [4:0] JCheck = 5'd15;
  localparam logic [4:0] JRelease = 5'd16;
  localparam logic [4:0] JReleasing = 5'd17;
  localparam logic [4:0] JUnlock = 5'd18;
  localparam logic [4:0] JRetire = 5'd19;
  localparam logic [4:0] JSettle = 5'd21;

  logic [NUM_TENANTS-1:0][4:0] state;
  logic [NUM_CONTEXTS-1:0] busy;
  tenant_t [NUM_CONTEXTS-1:0] owner;
  logic [NUM_TENANTS-1:0] has_ctx;
  ctx_t [NUM_TENANTS-1:0] ctx_of;
  logic [NUM_CONTEXTS-1:0][2:0] tickets;
  logic [NUM_CONTEXTS-1:0] active;
  logic [NUM_CONTEXTS-1:0] issued_all;
  logic [NUM_CONTEXTS-1:0] primed;
  logic claim;
  logic claim_fill;
  ctx_t claim_ctx;
  logic spill_start;
  ctx_t victim_ctx;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      state[t] = 5'(u_dut.u_job.state_q[t]);
    end
  end

  assign busy = u_dut.ctx_busy_q;
  assign owner = u_dut.ctx_owner_q;
  assign has_ctx = u_dut.has_ctx_q;
  assign ctx_of = u_dut.ctx_q;
  assign tickets = u_dut.u_issue.tickets_q;
  assign active = u_dut.u_issue.active_q;
  assign issued_all = u_dut.u_issue.issued_all_q;
  assign primed = u_dut.u_issue.primed_q;
  assign claim = u_dut.claim;
  assign claim_fill = u_dut.claim_fill;
  assign claim_ctx = u_dut.claim_ctx;
  assign spill_start = u_dut.spill_start;
  assign victim_ctx = u_dut.victim_ctx;

  function automatic logic onehot(logic [NUM_TENANTS-1:0] bits);
    return bits != '0 && (bits & (bits - 1'b1)) == '0;
  endfunction

  // Find the visit in progress and the jobs that may own each port's request
  tenant_t serve_tenant;
  logic [NUM_TENANTS-1:0] retire_state;
  logic [NUM_TENANTS-1:0] fin_state;
  logic [NUM_TENANTS-1:0] primed_state;

  assign serve_tenant = u_dut.u_issue.cur_q;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      retire_state[t] = state[t] == JRetire;
      // A new job's first page may be out from its claim until its stream starts, and a failed
      // setup waits for it before the unlock
      primed_state[t] = state[t] == JSetup || state[t] == JReserve || state[t] == JReserving ||
                        state[t] == JStart || state[t] == JSettle;
      fin_state[t] = state[t] == JFin && has_ctx[t] && ctx_of[t] == fin_o.ctx;
    end
  end

  // Follow each finalize from its request to its completion
  logic [NUM_CONTEXTS-1:0] fin_open_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fin_open_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (fin_done_valid_i && fin_done_i.ctx == ctx_t'(c)) begin
          fin_open_q[c] <= 1'b0;
        end else if (fin_valid_o && fin_ready_i && fin_o.ctx == ctx_t'(c)) begin
          fin_open_q[c] <= 1'b1;
        end
      end
    end
  end

  // Note the jobs whose draft rows are reserved
  logic [NUM_TENANTS-1:0] reserved_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (state[t] == JFree && u_dut.u_job.take_i &&
            u_dut.u_job.take_tenant_i == tenant_t'(t)) begin
          reserved_q[t] <= 1'b0;
        end else if (state[t] == JReserving && u_dut.u_job.rsp_hit[t] &&
                     u_dut.u_job.rsp_q.event_kind == SCRATCH_RESERVED &&
                     u_dut.u_job.rsp_q.status == ST_OK) begin
          reserved_q[t] <= 1'b1;
        end
      end
    end
  end

  // Constrain the arrays and the finalize unit: a page outcome names a context with a ticket in
  // flight, and a finalize completion one with a finalize open
  always_comb begin
    if (rst_ni) begin
      if (ticket_done_valid_i) assume (tickets[ticket_done_i.ctx] != '0);
      if (page_fail_valid_i) assume (tickets[page_fail_i.ctx] != '0);
      if (ticket_done_valid_i && page_fail_valid_i && ticket_done_i.ctx == page_fail_i.ctx) begin
        assume (tickets[page_fail_i.ctx] >= 3'd2);
      end
      if (fin_done_valid_i) assume (fin_open_q[fin_done_i.ctx]);

      // Report the draft rows of a job written once, and only after they are reserved
      if (u_dut.u_job.rsp_valid_q && u_dut.u_job.rsp_q.event_kind == SCRATCH_WRITTEN) begin
        for (int t = 0; t < NUM_TENANTS; t++) begin
          if (u_dut.u_job.rsp_hit[t]) assume (reserved_q[t] && !u_dut.u_job.written_q[t]);
        end
      end
    end
  end

  // Find each context's holders and the contexts given up in this cycle
  logic [NUM_CONTEXTS-1:0][NUM_TENANTS-1:0] holders;
  logic [NUM_CONTEXTS-1:0] given_up;

  always_comb begin
    given_up = '0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        holders[c][t] = has_ctx[t] && ctx_of[t] == ctx_t'(c);
        if (holders[c][t] && (u_dut.retire_accept[t] || u_dut.spill_end[t])) given_up[c] = 1'b1;
      end
    end
  end

  logic [NUM_CONTEXTS-1:0] busy_q;
  tenant_t [NUM_CONTEXTS-1:0] owner_q;
  logic [NUM_CONTEXTS-1:0] given_up_q;
  logic [NUM_CONTEXTS-1:0] claimed_q;

  always_ff @(posedge clk_i) begin
    busy_q <= busy;
    owner_q <= owner;
    given_up_q <= given_up;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      claimed_q[c] <= claim && claim_ctx == ctx_t'(c);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        // One owner per context, and the owner changes only by a claim, a retire or a spill end
        assert (busy[c] ? (holders[c] == (NUM_TENANTS'(1) << owner[c])) : (holders[c] == '0));
        assert (owner[c] == owner_q[c] || claimed_q[c]);
        assert (!busy[c] || busy_q[c] || claimed_q[c]);
        assert (busy[c] || !busy_q[c] || (given_up_q[c] && !claimed_q[c]));

        // Keep tickets on a streaming or draining holder
        if (tickets[c] != '0 || active[c]) begin
          assert (busy[c] && (state[owner[c]] == JStream ||
                              (!active[c] && (state[owner[c]] == JDrain || primed_state[owner[c]]))));
        end
        assert (!(issued_all[c] && active[c]));
        if (fin_open_q[c]) begin
          assert (busy[c] && state[owner[c]] == JFinishing && tickets[c] == '0);
        end
      end

      // A claim meets a free context, or takes over the context of a job being spilled
      if (claim) begin
        claim_drained : assert (tickets[claim_ctx] == '0 && !active[claim_ctx]);
        if (busy[claim_ctx]) begin
          claim_takeover : assert (!claim_fill && state[owner[claim_ctx]] == JSpill &&
                                   u_dut.u_ctx.freeing_q &&
                                   u_dut.u_ctx.freeing_ctx_q == claim_ctx);
        end
      end
      if (u_dut.u_ctx.freeing_q && busy[u_dut.u_ctx.freeing_ctx_q]) begin
        freeing_owner : assert (owner[u_dut.u_ctx.freeing_ctx_q] == u_dut.u_ctx.freeing_owner_q);
      end
      if (spill_start) begin
        spill_drained : assert (tickets[victim_ctx] == '0 && busy[victim_ctx] &&
                                state[owner[victim_ctx]] == JStream);
      end
      if (fin_valid_o) begin
        fin_drained : assert (tickets[fin_o.ctx] == '0 && issued_all[fin_o.ctx] &&
                              busy[fin_o.ctx] && state[owner[fin_o.ctx]] == JFin);
      end

      // Keep the visit in progress on its tenant's context, which no spill may take
      if (3'(u_dut.u_issue.visit_q) == 3'd4) begin
        if (has_ctx[serve_tenant]) begin
          assert (ctx_of[serve_tenant] == u_dut.u_issue.cur_ctx_q);
        end
        assert (!(state[serve_tenant] inside {JFree, JCtx, JSetup, JReserve, JReserving, JStart,
                                              JSpill, JSpilled, JFill}));
      end
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (active[c] || tickets[c] != '0 || primed[c]) begin
          assert (u_dut.u_issue.tenant_q[c] == owner[c]);
        end
        if (primed[c]) begin
          assert (busy[c] && !active[c] &&
                  state[owner[c]] inside {JSetup, JReserve, JReserving, JStart, JSettle});
        end

        // Never let the update port hold the unlock of a failed setup whose primed page may still
        // load
        if (primed[c] && state[owner[c]] == JUnlock && u_dut.ctx_prime_ok_q[c]) begin
          assert (!(u_dut.u_job.u_upd_port.valid_o && u_dut.u_job.u_upd_port.owner_q[owner[c]]));
        end
      end

      // Complete, unlock and retire a job only once its context has no page out or due
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (state[t] inside {JDone, JUnlock, JRetire} && has_ctx[t]) begin
          assert (tickets[ctx_of[t]] == '0 && !primed[ctx_of[t]]);
        end
      end

      // Follow the draft rows from their reservation to the end of their reads
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (state[t] inside {JCtx, JSetup, JReserve, JReserving, JSettle}) begin
          assert (!reserved_q[t] && !u_dut.u_job.written_q[t]);
        end
        if (state[t] inside {JFree, JUnlock, JRetire, JDone, JLock, JCheck, JRelease,
                             JReleasing}) begin
          assert (u_dut.u_job.written_q[t] || !reserved_q[t]);
        end
        if (u_dut.u_job.written_q[t]) assert (reserved_q[t]);
        if (u_dut.u_job.reading_q[t]) begin
          assert (u_dut.u_job.written_q[t] &&
                  state[t] inside {JStart, JStream, JSpill, JSpilled, JFill, JFin, JFinishing,
                                   JWritten, JDrain});
        end
      end

      // Keep a primed job's cursor on its own context until its stream starts
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (u_dut.u_job.prime_due_q[t]) begin
          assert (state[t] == JSetup && !u_dut.u_job.primed_q[t]);
        end
        if (u_dut.u_job.primed_q[t] && state[t] inside {JSetup, JReserve, JReserving, JStart}) begin
          assert (has_ctx[t] && u_dut.u_issue.tenant_q[ctx_of[t]] == t &&
                  !active[ctx_of[t]]);
        end
      end

      // Keep a primed job's cursor only on its own context
      if (u_dut.stream_start && u_dut.start_keep) begin
        start_kept : assert (!u_dut.start_prime &&
                             u_dut.ctx_prime_ok_q[ctx_of[u_dut.start_tenant]] &&
                             u_dut.u_issue.tenant_q[ctx_of[u_dut.start_tenant]] ==
                             u_dut.start_tenant);
      end

      // Keep a primed job's context allowed to load its first page until its stream starts
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (primed[c] && state[owner[c]] inside {JSetup, JReserve, JReserving, JStart}) begin
          assert (u_dut.u_job.primed_q[owner[c]]);
        end
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (u_dut.u_job.primed_q[t] && (state[t] inside {JSetup, JReserve, JReserving} ||
                                        (state[t] == JStart && !u_dut.u_job.abort_q[t]))) begin
          assert (u_dut.ctx_prime_ok_q[ctx_of[t]]);
        end
      end

      // Tie the update, retire and finalize ports to the job that asked
      if (u_dut.u_job.u_upd_port.valid_o) begin
        upd_owner : assert (onehot(u_dut.u_job.u_upd_port.owner_q) &&
                            (u_dut.u_job.u_upd_port.owner_q & u_dut.u_job.upd_req) ==
                            u_dut.u_job.u_upd_port.owner_q);
      end
      if (u_dut.u_job.u_retire_port.valid_o) begin
        retire_owner : assert (onehot(u_dut.u_job.u_retire_port.owner_q) &&
                               (u_dut.u_job.u_retire_port.owner_q & retire_state &
                                u_dut.u_job.retire_req) == u_dut.u_job.u_retire_port.owner_q);
      end
      if (fin_valid_o) begin
        fin_owner : assert (onehot(u_dut.u_job.u_fin_port.owner_q) &&
                            (u_dut.u_job.u_fin_port.owner_q & fin_state) ==
                            u_dut.u_job.u_fin_port.owner_q);
      end

      // Hold a context exactly in the states that use one
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (state[t] == JSetup || state[t] == JReserve || state[t] == JReserving ||
            state[t] == JStart || state[t] == JStream || state[t] == JFill ||
            state[t] == JFin || state[t] == JFinishing || state[t] == JWritten ||
            state[t] == JSettle) begin
          assert (has_ctx[t]);
        end
        if (state[t] == JFin || state[t] == JFinishing || state[t] == JWritten) begin
          assert (issued_all[ctx_of[t]]);
        end
        if (state[t] inside {JFree, JCtx, JSpilled}) begin
          assert (!has_ctx[t]);
        end
      end
    end
  end

endmodule
