// Sequence table unit test

module tb_seq_table;
  import yr_pkg::*;

  localparam int unsigned Updaters = 4;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned Watchdog = Cycles + 2000;
  localparam int unsigned StallLimit = 500;
  localparam int unsigned TestSeqs = 64;
  localparam addr_t TableBase = 40'h00_4000_0000;

  typedef struct packed {
    tenant_t               tenant;
    len_t                  length;
    logic [NODE_CNT_W-1:0] draft;
    slot_t                 slot;
    logic [LIST_W-1:0]     list_offset;
  } fields_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned last_progress = 0;

  logic [NUM_SEQS-1:0] live;
  lock_e [NUM_SEQS-1:0] lock;
  logic [NUM_SEQS-1:0] fault;
  tenant_t [NUM_SEQS-1:0] tenant;
  logic lookup_valid = 1'b0;
  seq_t lookup_seq = '0;
  logic lookup_ready;
  logic lookup_rsp_valid;
  seq_entry_t lookup_rsp;
  logic [Updaters-1:0] upd_valid = '0;
  seq_upd_t [Updaters-1:0] upd = '0;
  logic [Updaters-1:0] upd_ready;
  logic fault_event;
  seq_t fault_seq;
  logic touch_fault;
  logic [1:0] bt_req_ready;
  logic [1:0] bt_rsp_valid;
  bt_rsp_t bt_rsp;
  logic probe_ready;
  logic probe_rsp_valid;
  bt_probe_rsp_t probe_rsp;
  logic wb_pending;
  logic cache_busy;
  logic fill_req_valid;
  rd_req_t fill_req;
  logic fill_word_ready;
  logic wb_req_valid;
  wr_req_t wb_req;
  logic wb_beat_valid;
  wr_beat_t wb_beat;

  // Model state
  logic model_live[NUM_SEQS];
  lock_e model_lock[NUM_SEQS];
  logic model_fault[NUM_SEQS];
  tenant_t model_tenant[NUM_SEQS];
  fields_t model_fields[NUM_SEQS];
  bit lookup_open = 1'b0;
  seq_t lookup_at;
  fields_t lookup_fields;
  int unsigned lookups = 0;
  int unsigned applied = 0;
  int unsigned dropped = 0;
  int unsigned rate = 50;

  always #5 clk_i = ~clk_i;

  yr_seq_table #(
      .NUM_UPDATERS  (Updaters),
      .NUM_BT_CLIENTS(2)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .table_base_i(TableBase),
      .live_o(live),
      .lock_o(lock),
      .fault_o(fault),
      .tenant_o(tenant),
      .lookup_valid_i(lookup_valid),
      .lookup_seq_i(lookup_seq),
      .lookup_ready_o(lookup_ready),
      .lookup_rsp_valid_o(lookup_rsp_valid),
      .lookup_rsp_o(lookup_rsp),
      .upd_valid_i(upd_valid),
      .upd_i(upd),
      .upd_ready_o(upd_ready),
      .fault_event_o(fault_event),
      .fault_seq_o(fault_seq),
      .touch_fault_o(touch_fault),
      .bt_req_valid_i('0),
      .bt_req_i('0),
      .bt_req_ready_o(bt_req_ready),
      .bt_rsp_valid_o(bt_rsp_valid),
      .bt_rsp_o(bt_rsp),
      .bt_rsp_ready_i('1),
      .bt_touch_valid_i(1'b0),
      .bt_touch_i('0),
      .probe_valid_i(1'b0),
      .probe_i('0),
      .probe_ready_o(probe_ready),
      .probe_rsp_valid_o(probe_rsp_valid),
      .probe_rsp_o(probe_rsp),
      .walk_active_i(1'b0),
      .walk_seq_i('0),
      .wb_query_seq_i('0),
      .wb_pending_o(wb_pending),
      .cache_busy_o(cache_busy),
      .fill_req_valid_o(fill_req_valid),
      .fill_req_o(fill_req),
      .fill_req_ready_i(1'b0),
      .fill_word_valid_i(1'b0),
      .fill_word_i('0),
      .fill_word_ready_o(fill_word_ready),
      .wb_req_valid_o(wb_req_valid),
      .wb_req_o(wb_req),
      .wb_req_ready_i(1'b0),
      .wb_beat_valid_o(wb_beat_valid),
      .wb_beat_o(wb_beat),
      .wb_beat_ready_i(1'b0),
      .wb_rsp_valid_i(1'b0),
      .wb_rsp_i('0)
  );

  // Handshake checks
  a_one_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(upd_ready & upd_valid))
  else begin
    $error("seq_table: two updates taken in one cycle");
    errors++;
  end
  a_ready_only_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (upd_ready & ~upd_valid) == '0)
  else begin
    $error("seq_table: update ready without a request");
    errors++;
  end
  a_port_zero_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid[0] |-> upd_ready[0])
  else begin
    $error("seq_table: update port 0 not taken at once");
    errors++;
  end
  a_lookup_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lookup_valid && lookup_ready) |=> lookup_rsp_valid)
  else begin
    $error("seq_table: lookup not answered in the next cycle");
    errors++;
  end
  a_cache_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(fault_event || touch_fault || fill_req_valid || wb_req_valid || wb_beat_valid || (|bt_rsp_valid) || probe_rsp_valid))
  else begin
    $error("seq_table: the cache moved with no client");
    errors++;
  end

  function automatic int unsigned plusarg_seed();
    int unsigned value;
    if (!$value$plusargs("seed=%d", value)) begin
      value = 1;
    end
    return value;
  endfunction

  // Each port updates its own sequences, as each unit owns the sequences it holds locked
  function automatic seq_t port_seq(int unsigned port);
    return seq_t'(($urandom_range(TestSeqs / Updaters - 1) * Updaters + port) * 7 % NUM_SEQS);
  endfunction

  function automatic seq_upd_t random_update(int unsigned port);
    seq_upd_t value;
    seq_t seq;
    lock_e locks[4] = '{LOCK_IDLE, LOCK_BUSY, LOCK_READING, LOCK_DRAINING};
    value = '0;
    seq = port_seq(port);
    value.seq = seq;
    value.entry.tenant = tenant_t'($urandom);
    value.entry.length = len_t'($urandom);
    value.entry.draft = NODE_CNT_W'($urandom);
    value.entry.slot = slot_t'($urandom);
    value.entry.list_offset = LIST_W'($urandom);
    unique case ($urandom_range(5))
      0: begin
        // Create, only where the table allows it
        if (!model_live[seq] || (model_lock[seq] == LOCK_BUSY)) begin
          value.write_fields = 1'b1;
          value.write_lock = 1'b1;
          value.write_live = 1'b1;
          value.write_fault = 1'b1;
          value.entry.live = 1'b1;
          value.entry.lock = LOCK_IDLE;
        end else begin
          value.write_lock = 1'b1;
          value.entry.lock = LOCK_BUSY;
        end
      end
      1: begin
        value.write_lock = 1'b1;
        value.entry.lock = locks[$urandom_range(3)];
      end
      2: begin
        value.write_live = 1'b1;
        value.write_lock = 1'b1;
        value.entry.live = 1'b0;
        value.entry.lock = LOCK_IDLE;
      end
      3: begin
        value.write_fields = 1'b1;
        value.write_lock = ($urandom_range(1) == 0);
        value.entry.lock = LOCK_READING;
        value.unless_draining = ($urandom_range(1) == 0);
      end
      4: begin
        value.write_fault = 1'b1;
        value.entry.fault = ($urandom_range(1) == 0);
      end
      default: begin
        value.unless_draining = 1'b1;
        value.write_lock = 1'b1;
        value.entry.lock = ($urandom_range(1) == 0) ? LOCK_IDLE : LOCK_READING;
        value.write_fields = ($urandom_range(1) == 0);
      end
    endcase
    return value;
  endfunction

  function automatic void apply_update(seq_upd_t value);
    if (value.unless_draining && (model_lock[value.seq] == LOCK_DRAINING)) begin
      dropped++;
      return;
    end
    applied++;
    if (value.write_live) model_live[value.seq] = value.entry.live;
    if (value.write_lock) model_lock[value.seq] = value.entry.lock;
    if (value.write_fault) model_fault[value.seq] = value.entry.fault;
    if (value.write_fields) begin
      model_tenant[value.seq] = value.entry.tenant;
      model_fields[value.seq] = '{
          tenant: value.entry.tenant,
          length: value.entry.length,
          draft: value.entry.draft,
          slot: value.entry.slot,
          list_offset: value.entry.list_offset
      };
    end
  endfunction

  // Check the views and answers, apply the updates taken, then drive the next cycle
  initial begin
    void'($urandom(plusarg_seed()));
    forever begin
      @(posedge clk_i);
      if (!rst_ni) continue;

      for (int s = 0; s < NUM_SEQS; s++) begin
        if ((live[s] !== model_live[s]) || (lock[s] !== model_lock[s]) || (fault[s] !== model_fault[s]) ||
            (model_live[s] && (tenant[s] !== model_tenant[s]))) begin
          $error("seq_table: seq %0d view live %0b lock %0d fault %0b tenant %0d, expected %0b %0d %0b %0d", s,
                 live[s], lock[s], fault[s], tenant[s], model_live[s], model_lock[s], model_fault[s],
                 model_tenant[s]);
          errors++;
        end
      end

      // Flops are read in the answer cycle, fields as of the lookup cycle
      if (lookup_rsp_valid) begin
        if (!lookup_open) begin
          $error("seq_table: lookup answer with no lookup");
          errors++;
        end else if ((lookup_rsp.live !== model_live[lookup_at]) ||
                     (lookup_rsp.lock !== model_lock[lookup_at]) ||
                     (lookup_rsp.fault !== model_fault[lookup_at]) ||
                     (model_live[lookup_at] &&
                      ((lookup_rsp.tenant !== lookup_fields.tenant) ||
                       (lookup_rsp.length !== lookup_fields.length) ||
                       (lookup_rsp.draft !== lookup_fields.draft) ||
                       (lookup_rsp.slot !== lookup_fields.slot) ||
                       (lookup_rsp.list_offset !== lookup_fields.list_offset)))) begin
          $error("seq_table: lookup of seq %0d answered %p, expected live %0b lock %0d fields %p", lookup_at,
                 lookup_rsp, model_live[lookup_at], model_lock[lookup_at], lookup_fields);
          errors++;
        end
        lookup_open = 1'b0;
        lookups++;
        last_progress = cycle;
      end
      if (lookup_valid && lookup_ready) begin
        lookup_open = 1'b1;
        lookup_at = lookup_seq;
        lookup_fields = model_fields[lookup_seq];
      end

      for (int p = 0; p < Updaters; p++) begin
        if (upd_valid[p] && upd_ready[p]) begin
          apply_update(upd[p]);
          last_progress = cycle;
        end
      end

      if ((cycle % 1000) == 0) rate = $urandom_range(100, 10);
      for (int p = 0; p < Updaters; p++) begin
        if (!upd_valid[p] || upd_ready[p]) begin
          if ((cycle < Cycles) && ($urandom_range(99) < rate)) begin
            upd_valid[p] <= 1'b1;
            upd[p] <= random_update(p);
          end else begin
            upd_valid[p] <= 1'b0;
          end
        end
      end
      lookup_valid <= (cycle < Cycles) && ($urandom_range(99) < rate);
      lookup_seq <= seq_t'(($urandom_range(TestSeqs - 1) * 7) % NUM_SEQS);
    end
  end

  // Run and judge
  initial begin
    $display("tb_seq_table: seed %0d", plusarg_seed());
    for (int s = 0; s < NUM_SEQS; s++) begin
      model_live[s] = 1'b0;
      model_lock[s] = LOCK_IDLE;
      model_fault[s] = 1'b0;
      model_tenant[s] = '0;
      model_fields[s] = '0;
    end
    repeat (4) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    for (int p = 1; p <= 4; p++) begin
      wait (cycle == p * Cycles / 4);
      $display("tb_seq_table: cycle %0d, %0d lookups, %0d updates applied, %0d dropped on DRAINING", cycle,
               lookups, applied, dropped);
    end
    repeat (10) @(posedge clk_i);
    if ((lookups < Cycles / 10) || (applied < Cycles / 10) || (dropped == 0)) begin
      $display("FAIL tb_seq_table: too few lookups, updates or dropped updates");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_seq_table");
    end else begin
      $display("FAIL tb_seq_table: %0d errors", errors);
      $fatal(1, "tb_seq_table failed");
    end
    $finish;
  end

  // Count cycles and watch for a hang
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "tb_seq_table: watchdog expired");
    end
    if ((cycle < Cycles) && ((cycle - last_progress) > StallLimit)) begin
      $fatal(1, "tb_seq_table: no progress for %0d cycles", StallLimit);
    end
  end

endmodule
