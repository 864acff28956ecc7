// Scheduler job state machines

`include "yr_assert.svh"

module yr_sched_job
  import yr_pkg::*;
#(
    parameter int unsigned TICKET_W = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch and job fields
    input logic                                         take_i,
    input tenant_t                                      take_tenant_i,
    input seq_t       [NUM_TENANTS-1:0]                 job_seq_i,
    input seq_entry_t [NUM_TENANTS-1:0]                 job_entry_i,
    input ring_idx_t  [NUM_TENANTS-1:0]                 job_index_i,
    input logic       [NUM_TENANTS-1:0][NODE_CNT_W-1:0] job_nodes_i,
    input row_idx_t   [NUM_TENANTS-1:0]                 job_rows_m1_i,
    input addr_t      [NUM_TENANTS-1:0]                 job_key_i,
    input addr_t      [NUM_TENANTS-1:0]                 job_value_i,
    input addr_t      [NUM_TENANTS-1:0]                 job_out_i,

    // Contexts
    input ctx_t [ NUM_TENANTS-1:0]               ctx_i,
    input logic [ NUM_TENANTS-1:0]               has_ctx_i,
    input logic [NUM_CONTEXTS-1:0][TICKET_W-1:0] tickets_i,
    input logic [NUM_CONTEXTS-1:0]               issued_all_i,
    input logic [NUM_CONTEXTS-1:0]               primed_i,

    // Claims, loads and spills
    input logic                      claim_i,
    input logic                      claim_fill_i,
    input logic    [NUM_TENANTS-1:0] claim_sel_i,
    input logic                      load_done_i,
    input status_e                   load_status_i,
    input tenant_t                   load_owner_i,
    input logic                      spill_start_i,
    input tenant_t                   victim_tenant_i,
    input logic                      victim_data_i,
    input logic                      spill_done_i,
    input logic                      spill_err_i,
    input tenant_t                   spill_owner_i,

    // Job states
    output logic    [NUM_TENANTS-1:0] has_job_o,
    output logic    [NUM_TENANTS-1:0] live_o,
    output logic    [NUM_TENANTS-1:0] claim_req_o,
    output logic    [NUM_TENANTS-1:0] spilled_o,
    output logic    [NUM_TENANTS-1:0] streaming_o,
    output logic    [NUM_TENANTS-1:0] in_spill_o,
    output logic    [NUM_TENANTS-1:0] in_setup_o,
    output logic    [NUM_TENANTS-1:0] owed_o,
    output logic    [NUM_TENANTS-1:0] between_o,
    output logic    [NUM_TENANTS-1:0] abort_o,
    output logic    [NUM_TENANTS-1:0] spill_end_o,
    output logic    [NUM_TENANTS-1:0] retire_accept_o,
    output logic                      stream_start_o,
    output logic                      start_prime_o,
    output logic                      start_keep_o,
    output tenant_t                   start_tenant_o,
    output logic    [NUM_TENANTS-1:0] prime_ok_o,

    // Sequence table
    input  lock_e    [NUM_SEQS-1:0] seq_lock_i,
    output logic                    upd_valid_o,
    output seq_upd_t                upd_o,
    input  logic                    upd_ready_i,

    // Draft rows in the KV write unit
    output logic         scratch_valid_o,
    output scratch_req_t scratch_o,
    input  logic         scratch_ready_i,
    output logic         scratch_release_valid_o,
    output scratch_req_t scratch_release_o,
    input  logic         scratch_release_ready_i,
    input  logic         scratch_rsp_valid_i,
    input  scratch_rsp_t scratch_rsp_i,

    // Page outcomes
    input logic         page_fail_valid_i,
    input page_fail_t   page_fail_i,
    input logic         ticket_done_valid_i,
    input stream_done_t ticket_done_i,

    // Finalize
    output logic         fin_valid_o,
    output fin_req_t     fin_o,
    input  logic         fin_ready_i,
    input  logic         fin_done_valid_i,
    input  stream_done_t fin_done_i,

    // Retire and completion
    output logic    retire_valid_o,
    output retire_t retire_o,
    input  logic    retire_ready_i,
    output logic    done_valid_o,
    output done_t   done_o,
    input  logic    done_ready_i
);

  typedef enum logic [4:0] {
    J_FREE,
    J_CTX,
    J_SETUP,
    J_RESERVE,
    J_RESERVING,
    J_START,
    J_STREAM,
    J_SPILL,
    J_SPILLED,
    J_FILL,
    J_FIN,
    J_FINISHING,
    J_WRITTEN,
    J_DRAIN,
    J_LOCK,
    J_CHECK,
    J_RELEASE,
    J_RELEASING,
    J_UNLOCK,
    J_RETIRE,
    J_DONE,
    J_SETTLE
  } job_state_e;

  // Job states and flags
  job_state_e [NUM_TENANTS-1:0] state_q;
  job_state_e [NUM_TENANTS-1:0] state_d;
  job_state_e [NUM_TENANTS-1:0] state_held;
  status_e [NUM_TENANTS-1:0] status_q;
  status_e [NUM_TENANTS-1:0] status_d;
  logic [NUM_TENANTS-1:0] live_q;
  logic [NUM_TENANTS-1:0] abort_q;
  logic [NUM_TENANTS-1:0] abort_d;
  logic [NUM_TENANTS-1:0] abort_held;
  logic [NUM_TENANTS-1:0] written_q;
  logic [NUM_TENANTS-1:0] written_d;
  logic [NUM_TENANTS-1:0] reading_q;
  logic [NUM_TENANTS-1:0] reading_d;
  logic [NUM_TENANTS-1:0] nodata_q;
  logic [NUM_TENANTS-1:0] prime_due_q;
  logic [NUM_TENANTS-1:0] primed_q;

  // Shared ports, each owned by one job at a time
  logic [NUM_TENANTS-1:0] upd_req;
  seq_upd_t [NUM_TENANTS-1:0] upd_payload;
  logic [NUM_TENANTS-1:0] upd_accept;
  logic [NUM_TENANTS-1:0] scratch_req;
  scratch_req_t [NUM_TENANTS-1:0] scratch_payload;
  logic [NUM_TENANTS-1:0] scratch_accept;
  logic [NUM_TENANTS-1:0] release_req;
  logic [NUM_TENANTS-1:0] release_accept;
  logic [NUM_TENANTS-1:0] fin_req;
  fin_req_t [NUM_TENANTS-1:0] fin_payload;
  logic [NUM_TENANTS-1:0] fin_accept;
  logic [NUM_TENANTS-1:0] retire_req;
  retire_t [NUM_TENANTS-1:0] retire_payload;
  logic [NUM_TENANTS-1:0] retire_accept;
  logic [NUM_TENANTS-1:0] done_req;
  done_t [NUM_TENANTS-1:0] done_payload;
  logic [NUM_TENANTS-1:0] done_accept;

  // Register scratch events, then match each to the job of its sequence
  logic rsp_valid_q;
  scratch_rsp_t rsp_q;
  logic [NUM_TENANTS-1:0] rsp_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= scratch_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scratch_rsp_valid_i) rsp_q <= scratch_rsp_i;
  end

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      rsp_hit[t] = rsp_valid_q && live_q[t] && (job_seq_i[t] == rsp_q.seq);
    end
  end

  // Start or resume one job's stream a cycle. A new job's context is primed with its first page
  // as soon as it is claimed, so that the page's reads overlap the setup.
  logic stream_start;
  logic start_prime;
  tenant_t start_tenant;
  logic [NUM_TENANTS-1:0] owed;

  always_comb begin
    stream_start = 1'b0;
    start_prime = 1'b0;
    start_tenant = '0;
    for (int t = NUM_TENANTS - 1; t >= 0; t--) begin
      if ((state_q[t] == J_START && !abort_q[t]) || prime_due_q[t]) begin
        stream_start = 1'b1;
        start_prime = prime_due_q[t];
        start_tenant = tenant_t'(t);
      end
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      owed[t] = !abort_q[t] && (state_q[t] == J_START || state_q[t] == J_SPILL ||
                                state_q[t] == J_SPILLED || state_q[t] == J_FILL);
    end
  end

  assign stream_start_o = stream_start;
  assign start_prime_o = start_prime;
  assign start_keep_o = primed_q[start_tenant];
  assign start_tenant_o = start_tenant;
  assign owed_o = owed;

  // Page, ticket and finalize outcomes of each job's context
  logic [NUM_TENANTS-1:0] holds_ctx;
  logic [NUM_TENANTS-1:0] fail_hit;
  logic [NUM_TENANTS-1:0] ticket_err_hit;
  logic [NUM_TENANTS-1:0] fin_hit;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      holds_ctx[t] = has_ctx_i[t];
      fail_hit[t] = page_fail_valid_i && holds_ctx[t] && (ctx_i[t] == page_fail_i.ctx);
      ticket_err_hit[t] = ticket_done_valid_i && ticket_done_i.err && holds_ctx[t] &&
                          (ctx_i[t] == ticket_done_i.ctx);
      fin_hit[t] = fin_done_valid_i && holds_ctx[t] && (ctx_i[t] == fin_done_i.ctx);
    end
  end

  // Find the lock left by a concurrent FREE, one cycle after the BUSY update
  seq_t check_seq_q;
  logic check_draining;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_seq_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (state_q[t] == J_LOCK && upd_accept[t]) check_seq_q <= job_seq_i[t];
      end
    end
  end

  assign check_draining = (seq_lock_i[check_seq_q] == LOCK_DRAINING);

  // Step every job
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      logic abort_event;
      status_e abort_status;
      logic drained;

      state_d[t] = state_q[t];
      status_d[t] = status_q[t];
      abort_d[t] = abort_q[t];
      written_d[t] = written_q[t];
      reading_d[t] = reading_q[t];
      drained = !has_ctx_i[t] || (tickets_i[ctx_i[t]] == '0);

      // Record the first reason to abort
      abort_event = 1'b1;
      abort_status = ST_AXI_ERROR;
      if (fail_hit[t]) begin
        abort_status = page_fail_i.status;
      end else if (ticket_err_hit[t] || (fin_hit[t] && fin_done_i.err)) begin
        abort_status = ST_AXI_ERROR;
      end else if (rsp_hit[t] && rsp_q.event_kind == SCRATCH_WRITTEN && rsp_q.status != ST_OK) begin
        abort_status = rsp_q.status;
      end else if (state_q[t] == J_SPILL && spill_owner_i == tenant_t'(t) && spill_done_i &&
                   spill_err_i) begin
        abort_status = ST_AXI_ERROR;
      end else if (state_q[t] == J_FILL && load_done_i && load_status_i != ST_OK) begin
        abort_status = load_status_i;
      end else begin
        abort_event = 1'b0;
      end
      // Keep the status of a failed setup or reservation, which ranks ahead of every failure of
      // the job's own transfers. The primed page can still fail while the job settles.
      if (abort_event && !abort_q[t]) begin
        abort_d[t] = 1'b1;
        if (state_q[t] != J_SETTLE) status_d[t] = abort_status;
      end

      // Mark the sequence READING once the draft rows are written
      if (rsp_hit[t] && rsp_q.event_kind == SCRATCH_WRITTEN) begin
        written_d[t] = 1'b1;
        if (rsp_q.status == ST_OK && !abort_q[t] && !abort_event) begin
          reading_d[t] = 1'b1;
        end
      end
      if (upd_accept[t] && reading_q[t]) begin
        reading_d[t] = 1'b0;
      end

      unique case (state_q[t])
        // Dispatches are taken below
        J_FREE: ;
        J_CTX: if (claim_i && !claim_fill_i && claim_sel_i[t]) state_d[t] = J_SETUP;
        J_SETUP: begin
          if (load_done_i && load_owner_i == tenant_t'(t)) begin
            if (load_status_i == ST_OK) begin
              state_d[t] = J_RESERVE;
            end else begin
              status_d[t] = load_status_i;
              state_d[t]  = J_SETTLE;
            end
          end
        end
        J_RESERVE: if (scratch_accept[t]) state_d[t] = J_RESERVING;
        J_RESERVING: begin
          if (rsp_hit[t] && rsp_q.event_kind == SCRATCH_RESERVED) begin
            if (rsp_q.status == ST_OK) begin
              state_d[t] = J_START;
            end else begin
              // Keep the first failure of an aborted job over the AXI_ERROR of its cancelled rows
              if (!(abort_q[t] && rsp_q.status == ST_AXI_ERROR)) status_d[t] = rsp_q.status;
              state_d[t] = J_SETTLE;
            end
          end
        end
        J_START: begin
          if (abort_q[t]) begin
            state_d[t] = J_DRAIN;
          end else if (stream_start && !start_prime && start_tenant == tenant_t'(t)) begin
            state_d[t] = J_STREAM;
          end
        end
        J_STREAM: begin
          if (abort_q[t]) begin
            state_d[t] = J_DRAIN;
          end else if (issued_all_i[ctx_i[t]] && drained) begin
            state_d[t] = J_FIN;
          end else if (spill_start_i && victim_tenant_i == tenant_t'(t)) begin
            state_d[t] = J_SPILL;
          end
        end
        J_SPILL: begin
          if (nodata_q[t] || (spill_done_i && spill_owner_i == tenant_t'(t))) begin
            state_d[t] = (abort_q[t] || abort_event) ? J_DRAIN : J_SPILLED;
          end
        end
        J_SPILLED: begin
          if (abort_q[t]) begin
            state_d[t] = J_DRAIN;
          end else if (claim_i && claim_fill_i && claim_sel_i[t]) begin
            state_d[t] = J_FILL;
          end
        end
        J_FILL: begin
          if (load_done_i && load_owner_i == tenant_t'(t)) begin
            state_d[t] = (abort_q[t] || abort_event) ? J_DRAIN : J_START;
          end
        end
        J_FIN: if (fin_accept[t]) state_d[t] = J_FINISHING;
        J_FINISHING: begin
          if (fin_hit[t]) state_d[t] = (abort_q[t] || abort_event) ? J_DRAIN : J_WRITTEN;
        end
        J_WRITTEN: begin
          if (abort_q[t]) begin
            state_d[t] = J_DRAIN;
          end else if (written_q[t] && !reading_q[t]) begin
            state_d[t] = J_DONE;
          end
        end
        J_DRAIN: if (drained && written_q[t] && !reading_q[t]) state_d[t] = J_LOCK;
        J_LOCK: if (upd_accept[t]) state_d[t] = J_CHECK;
        J_CHECK: state_d[t] = check_draining ? J_DONE : J_RELEASE;
        J_RELEASE: if (release_accept[t]) state_d[t] = J_RELEASING;
        J_RELEASING: begin
          if (rsp_hit[t] && rsp_q.event_kind == SCRATCH_RELEASED) state_d[t] = J_DONE;
        end
        // Complete a failed setup only once its primed page cannot load and its ticket is back
        J_SETTLE: if (!primed_i[ctx_i[t]] && drained) state_d[t] = J_DONE;
        // Unlock and retire only after the completion is taken, so that the next command of the
        // sequence cannot complete ahead of it. The unlock of a DRAINING sequence is dropped.
        J_DONE: if (done_accept[t]) state_d[t] = J_UNLOCK;
        J_UNLOCK: if (upd_accept[t]) state_d[t] = J_RETIRE;
        J_RETIRE: if (retire_accept[t]) state_d[t] = J_FREE;
        default: state_d[t] = J_FREE;
      endcase

      // Take a dispatch last. The flags of the later states are loaded from the next state
      // without it, which a dispatch cannot change, so that they do not wait for the dispatch.
      state_held[t] = state_d[t];
      abort_held[t] = abort_d[t];
      if (state_q[t] == J_FREE && take_i && take_tenant_i == tenant_t'(t)) begin
        state_d[t]   = J_CTX;
        status_d[t]  = ST_OK;
        abort_d[t]   = 1'b0;
        written_d[t] = 1'b0;
        reading_d[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: J_FREE};
      status_q <= '{default: ST_OK};
      live_q <= '0;
      abort_q <= '0;
      written_q <= '0;
      reading_q <= '0;
      nodata_q <= '0;
      prime_due_q <= '0;
      primed_q <= '0;
    end else begin
      state_q   <= state_d;
      status_q  <= status_d;
      abort_q   <= abort_d;
      written_q <= written_d;
      reading_q <= reading_d;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (take_i && take_tenant_i == tenant_t'(t)) begin
          live_q[t] <= 1'b1;
        end else if (retire_accept[t]) begin
          live_q[t] <= 1'b0;
        end
      end
      if (spill_start_i) nodata_q[victim_tenant_i] <= !victim_data_i;

      // Prime a new job's context once, and start its stream later from the primed cursor
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (state_q[t] == J_CTX && state_d[t] == J_SETUP) begin
          prime_due_q[t] <= 1'b1;
        end else if (stream_start && start_prime && start_tenant == tenant_t'(t)) begin
          prime_due_q[t] <= 1'b0;
          primed_q[t] <= 1'b1;
        end else if (state_d[t] != J_SETUP) begin
          prime_due_q[t] <= 1'b0;
        end
        if (state_q[t] != J_SETUP && state_q[t] != J_RESERVE && state_q[t] != J_RESERVING &&
            state_q[t] != J_START) begin
          primed_q[t] <= 1'b0;
        end else if (stream_start && !start_prime && start_tenant == tenant_t'(t)) begin
          primed_q[t] <= 1'b0;
        end
      end
    end
  end

  // Keep the job flags that the claim and spill logic reads in flops of their own, loaded from the
  // next state, so that their readers start at a register and not at a decode of the state.
  logic [NUM_TENANTS-1:0] has_job_q;
  logic [NUM_TENANTS-1:0] claim_req_q;
  logic [NUM_TENANTS-1:0] spilled_q;
  logic [NUM_TENANTS-1:0] streaming_q;
  logic [NUM_TENANTS-1:0] in_spill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      has_job_q <= '0;
      claim_req_q <= '0;
      spilled_q <= '0;
      streaming_q <= '0;
      in_spill_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        has_job_q[t] <= (state_d[t] != J_FREE);
        claim_req_q[t] <= (state_d[t] == J_CTX);
        spilled_q[t] <= (state_held[t] == J_SPILLED) && !abort_held[t];
        streaming_q[t] <= (state_held[t] == J_STREAM) && !abort_held[t];
        in_spill_q[t] <= (state_held[t] == J_SPILL);
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_flag_checks
    `YR_ASSERT(a_flags_follow_state,
               {claim_req_q[t], spilled_q[t], streaming_q[t], in_spill_q[t]} ==
               {state_q[t] == J_CTX, state_q[t] == J_SPILLED && !abort_q[t],
                state_q[t] == J_STREAM && !abort_q[t], state_q[t] == J_SPILL})
    `YR_ASSERT(a_spill_end_state,
               spill_end_o[t] == (state_q[t] == J_SPILL && state_d[t] != J_SPILL))
  end

  // Requests of each job on the shared ports
  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      upd_req[t] = reading_q[t] || state_q[t] == J_LOCK || state_q[t] == J_UNLOCK;
      upd_payload[t] = '0;
      upd_payload[t].seq = job_seq_i[t];
      upd_payload[t].unless_draining = 1'b1;
      upd_payload[t].write_lock = 1'b1;
      if (reading_q[t]) begin
        upd_payload[t].entry.lock = LOCK_READING;
      end else if (state_q[t] == J_LOCK) begin
        upd_payload[t].entry.lock = LOCK_BUSY;
      end else begin
        upd_payload[t].entry.lock = LOCK_IDLE;
      end

      scratch_req[t] = (state_q[t] == J_RESERVE);
      release_req[t] = (state_q[t] == J_RELEASE);
      scratch_payload[t].tenant = tenant_t'(t);
      scratch_payload[t].seq = job_seq_i[t];
      scratch_payload[t].entry = job_entry_i[t];
      scratch_payload[t].key_addr = job_key_i[t];
      scratch_payload[t].value_addr = job_value_i[t];
      scratch_payload[t].nodes = job_nodes_i[t];

      fin_req[t] = (state_q[t] == J_FIN);
      fin_payload[t].ctx = ctx_i[t];
      fin_payload[t].rows_m1 = job_rows_m1_i[t];
      fin_payload[t].out = job_out_i[t];

      retire_req[t] = (state_q[t] == J_RETIRE);
      retire_payload[t].tenant = tenant_t'(t);
      retire_payload[t].seq = job_seq_i[t];

      done_req[t] = (state_q[t] == J_DONE);
      done_payload[t].tenant = tenant_t'(t);
      done_payload[t].index = job_index_i[t];
      done_payload[t].opcode = OP_TREE;
      done_payload[t].seq = $bits(done_payload[t].seq)'(job_seq_i[t]);
      done_payload[t].status = status_q[t];
      done_payload[t].length = job_entry_i[t].length;
    end
  end

  yr_sched_port #(
      .T(seq_upd_t),
      .N(NUM_TENANTS)
  ) u_upd_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (upd_req),
      .payload_i(upd_payload),
      .valid_o  (upd_valid_o),
      .payload_o(upd_o),
      .ready_i  (upd_ready_i),
      .accept_o (upd_accept)
  );

  yr_sched_port #(
      .T(scratch_req_t),
      .N(NUM_TENANTS)
  ) u_scratch_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (scratch_req),
      .payload_i(scratch_payload),
      .valid_o  (scratch_valid_o),
      .payload_o(scratch_o),
      .ready_i  (scratch_ready_i),
      .accept_o (scratch_accept)
  );

  yr_sched_port #(
      .T(scratch_req_t),
      .N(NUM_TENANTS)
  ) u_release_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (release_req),
      .payload_i(scratch_payload),
      .valid_o  (scratch_release_valid_o),
      .payload_o(scratch_release_o),
      .ready_i  (scratch_release_ready_i),
      .accept_o (release_accept)
  );

  yr_sched_port #(
      .T(fin_req_t),
      .N(NUM_TENANTS)
  ) u_fin_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (fin_req),
      .payload_i(fin_payload),
      .valid_o  (fin_valid_o),
      .payload_o(fin_o),
      .ready_i  (fin_ready_i),
      .accept_o (fin_accept)
  );

  yr_sched_port #(
      .T(retire_t),
      .N(NUM_TENANTS)
  ) u_retire_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (retire_req),
      .payload_i(retire_payload),
      .valid_o  (retire_valid_o),
      .payload_o(retire_o),
      .ready_i  (retire_ready_i),
      .accept_o (retire_accept)
  );

  yr_sched_port #(
      .T(done_t),
      .N(NUM_TENANTS)
  ) u_done_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (done_req),
      .payload_i(done_payload),
      .valid_o  (done_valid_o),
      .payload_o(done_o),
      .ready_i  (done_ready_i),
      .accept_o (done_accept)
  );

  // Job flags for the other units
  logic [NUM_TENANTS-1:0] in_check;
  logic [NUM_TENANTS-1:0] finishing;

  always_comb begin
    for (int t = 0; t < NUM_TENANTS; t++) begin
      has_job_o[t] = has_job_q[t];
      claim_req_o[t] = claim_req_q[t];
      spilled_o[t] = spilled_q[t];
      streaming_o[t] = streaming_q[t];
      in_spill_o[t] = in_spill_q[t];
      in_setup_o[t] = (state_q[t] == J_SETUP) || (state_q[t] == J_RESERVE) ||
                      (state_q[t] == J_RESERVING) || (state_q[t] == J_FILL);
      in_check[t] = (state_q[t] == J_CHECK);
      spill_end_o[t] = in_spill_q[t] &&
                       (nodata_q[t] || (spill_done_i && spill_owner_i == tenant_t'(t)));
      prime_ok_o[t] = (state_q[t] == J_SETUP) || (state_q[t] == J_RESERVE) ||
                      (state_q[t] == J_RESERVING) || (state_q[t] == J_START && !abort_q[t]);

      // Flag jobs between their last page and the next job's stream
      finishing[t] = (state_q[t] == J_STREAM && has_ctx_i[t] && issued_all_i[ctx_i[t]]) ||
                     state_q[t] == J_FIN || state_q[t] == J_FINISHING ||
                     state_q[t] == J_WRITTEN || state_q[t] == J_SETTLE ||
                     state_q[t] == J_UNLOCK || state_q[t] == J_RETIRE || state_q[t] == J_DONE;
      between_o[t] = !abort_q[t] && (finishing[t] || state_q[t] == J_CTX ||
                                     state_q[t] == J_SETUP || state_q[t] == J_RESERVE ||
                                     state_q[t] == J_RESERVING);
    end
  end

  assign live_o = live_q;
  assign abort_o = abort_q;
  assign retire_accept_o = retire_accept;

  // Checks
  `YR_ASSERT(a_fin_drained, fin_valid_o |-> (tickets_i[fin_o.ctx] == '0))
  `YR_ASSERT(a_fin_issued, fin_valid_o |-> issued_all_i[fin_o.ctx])
  `YR_ASSERT(a_rsp_one_job, rsp_valid_q |-> $onehot(rsp_hit))
  `YR_ASSERT(a_upd_lock_only, upd_valid_o |-> (upd_o.write_lock && upd_o.unless_draining))
  `YR_ASSERT_NEVER(a_upd_no_fields,
                   upd_valid_o && (upd_o.write_fields || upd_o.write_live || upd_o.write_fault))
  `YR_ASSERT(a_one_check, $onehot0(in_check))
  `YR_ASSERT(a_spill_owner, spill_start_i |-> (state_q[victim_tenant_i] == J_STREAM))
  `YR_ASSERT_NEVER(a_spill_engine_idle, spill_done_i && state_q[spill_owner_i] != J_SPILL)
  `YR_ASSERT(a_prime_new_job, (stream_start && start_prime) |-> (state_q[start_tenant] == J_SETUP))

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_job_checks
    `YR_ASSERT(a_has_job_state, has_job_o[t] == (state_q[t] != J_FREE))
    `YR_ASSERT(a_live_has_job, live_o[t] |-> has_job_o[t])
    `YR_ASSERT(a_reading_with_written, reading_q[t] |-> written_q[t])
    `YR_ASSERT_NEVER(a_reading_in_lock,
                     reading_q[t] && (state_q[t] == J_LOCK || state_q[t] == J_UNLOCK))
  end

  // Hold a context in every state that uses one, and none before the claim or after the retire
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_ctx_state_checks
    `YR_ASSERT(a_state_holds_ctx,
               (state_q[t] inside {J_SETUP, J_RESERVE, J_RESERVING, J_START, J_STREAM, J_FILL,
                                   J_FIN, J_FINISHING, J_WRITTEN, J_SETTLE}) |-> has_ctx_i[t])
    `YR_ASSERT(a_state_no_ctx,
               (state_q[t] inside {J_FREE, J_CTX, J_SPILLED}) |-> !has_ctx_i[t])
    `YR_ASSERT(a_unlock_drained,
               (state_q[t] inside {J_DONE, J_UNLOCK, J_RETIRE} && has_ctx_i[t]) |->
               (tickets_i[ctx_i[t]] == '0 && !primed_i[ctx_i[t]]))
    `YR_ASSERT(a_fin_state_issued,
               (state_q[t] inside {J_FIN, J_FINISHING, J_WRITTEN}) |-> issued_all_i[ctx_i[t]])
  end

endmodule
