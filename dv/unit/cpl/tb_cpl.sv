// Completion unit test

module tb_cpl;
  import yr_pkg::*;

  localparam int unsigned Sources = 4;
  localparam int unsigned Phases = 3;
  localparam int unsigned PhaseCommands = 1500;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned StallLimit = 2000;
  localparam int unsigned RetireLimit = 4;
  localparam int unsigned ErrorPercent = 4;
  localparam addr_t CqRegion = 40'h10_0000_0000;
  localparam addr_t MsiRegion = 40'h20_0000_0000;

  typedef logic [AXI_DATA_W-1:0] word_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;

  typedef struct {
    tenant_t tenant;
    status_e status;
    addr_t addr;
    cpl_t entry;
    bit acked;
    bit failed;
  } issued_t;

  typedef struct {
    tenant_t tenant;
    addr_t addr;
    logic [31:0] data;
  } msi_t;

  typedef struct {
    logic [WR_COOKIE_W-1:0] cookie;
    bit msi;
    tenant_t tenant;
    int unsigned issue;
    bit err;
    int unsigned due;
    bit sent;
  } owed_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned last_progress = 0;

  logic [Sources-1:0] done_valid = '0;
  done_t [Sources-1:0] done = '0;
  logic [Sources-1:0] done_ready;
  addr_t [NUM_TENANTS-1:0] cq_base;
  ring_idx_t [NUM_TENANTS-1:0] cq_mask;
  addr_t [NUM_TENANTS-1:0] msi_addr;
  logic [NUM_TENANTS-1:0][31:0] msi_data;
  ring_idx_t [NUM_TENANTS-1:0] cq_tail;
  logic retire_valid;
  tenant_t retire_tenant;
  logic [NUM_TENANTS-1:0] cpl_error;
  logic [NUM_TENANTS-1:0] msi_error;
  logic written;
  logic written_error;
  logic wr_req_valid;
  wr_req_t wr_req;
  logic wr_req_ready = 1'b0;
  logic wr_beat_valid;
  wr_beat_t wr_beat;
  logic wr_beat_ready = 1'b0;
  logic wr_rsp_valid = 1'b0;
  wr_rsp_t wr_rsp = '0;
  logic busy;

  // Model state
  int unsigned to_send[Sources];
  int unsigned accepted = 0;
  int unsigned retired = 0;
  int unsigned entry_writes = 0;
  int unsigned msi_writes = 0;
  int unsigned failed_writes = 0;
  int unsigned msi_failures = 0;
  int unsigned wraps = 0;
  issued_t issued[$];
  int unsigned issue_base = 0;
  int unsigned write_next = 0;
  msi_t msi_expected[$];
  owed_t owed[$];
  wr_req_t requests[$];
  ring_idx_t alloc_tail[NUM_TENANTS];
  bit alloc_phase[NUM_TENANTS];
  ring_idx_t pub_tail[NUM_TENANTS];
  logic [NUM_TENANTS-1:0] want_cpl_error = '0;
  logic [NUM_TENANTS-1:0] want_msi_error = '0;
  int unsigned head_acked_for = 0;
  int unsigned settle = 0;
  int unsigned req_rate = 70;
  int unsigned beat_rate = 70;
  int unsigned send_rate = 50;
  bit work_last = 1'b0;
  int unsigned quiet_for = 0;
  int unsigned busy_checks = 0;
  int unsigned idle_checks = 0;
  int unsigned pause_until = 0;

  always #5 clk_i = ~clk_i;

  yr_cpl #(
      .NUM_SOURCES(Sources)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .done_valid_i(done_valid),
      .done_i(done),
      .done_ready_o(done_ready),
      .cq_base_i(cq_base),
      .cq_mask_i(cq_mask),
      .msi_addr_i(msi_addr),
      .msi_data_i(msi_data),
      .cq_tail_o(cq_tail),
      .retire_valid_o(retire_valid),
      .retire_tenant_o(retire_tenant),
      .cpl_error_o(cpl_error),
      .msi_error_o(msi_error),
      .written_o(written),
      .written_error_o(written_error),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_o(wr_req),
      .wr_req_ready_i(wr_req_ready),
      .wr_beat_valid_o(wr_beat_valid),
      .wr_beat_o(wr_beat),
      .wr_beat_ready_i(wr_beat_ready),
      .wr_rsp_valid_i(wr_rsp_valid),
      .wr_rsp_i(wr_rsp),
      .busy_o(busy)
  );

  // Handshake checks
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_req_valid && !wr_req_ready) |=> (wr_req_valid && $stable(wr_req)))
  else begin
    $error("cpl: write request dropped or changed before it was taken");
    errors++;
  end
  a_beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_beat_valid && !wr_beat_ready) |=> (wr_beat_valid && $stable(wr_beat)))
  else begin
    $error("cpl: write beat dropped or changed before it was taken");
    errors++;
  end
  a_ready_only_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_ready & ~done_valid) == '0)
  else begin
    $error("cpl: done_ready without done_valid");
    errors++;
  end
  a_one_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(done_ready & done_valid))
  else begin
    $error("cpl: two outcomes taken in one cycle");
    errors++;
  end
  a_source_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (done_valid[0] && !done_ready[0]) |=> (done_valid[0] && $stable(done[0])))
  else begin
    $error("cpl: testbench changed an outcome before it was taken");
    errors++;
  end

  function automatic int unsigned plusarg_seed();
    int unsigned value;
    if (!$value$plusargs("seed=%d", value)) begin
      value = 1;
    end
    return value;
  endfunction

  // Pick ring sizes, bases and MSI settings, and restart every ring at entry 0
  function automatic void new_settings();
    for (int t = 0; t < NUM_TENANTS; t++) begin
      ring_idx_t mask;
      mask = ring_idx_t'((1 << $urandom_range(5, 1)) - 1);
      if (mask == cq_mask[t]) begin
        mask = ring_idx_t'({mask, 1'b1});
      end
      cq_mask[t] = mask;
      cq_base[t] = CqRegion + addr_t'(t) * 40'h1_0000 + addr_t'($urandom_range(15)) * 40'h1000;
      if ($urandom_range(3) == 0) begin
        msi_addr[t] = '0;
      end else begin
        msi_addr[t] = MsiRegion + addr_t'(t) * 40'h100 + addr_t'($urandom_range(7)) * 4;
      end
      msi_data[t] = $urandom;
      alloc_tail[t] = '0;
      alloc_phase[t] = 1'b0;
      pub_tail[t] = '0;
    end
    settle = 2;
  endfunction

  function automatic done_t random_done(int unsigned source);
    done_t value;
    status_e statuses[8] = '{ST_OK, ST_OK, ST_OK, ST_QUOTA_EXCEEDED, ST_POOL_EMPTY,
        ST_FOREIGN_SEQUENCE, ST_COUNT_OVERFLOW, ST_AXI_ERROR};
    opcode_e opcodes[6] = '{OP_SEQ_NEW, OP_APPEND, OP_FORK, OP_TREE, OP_ACCEPT, OP_FREE};
    value.tenant = tenant_t'($urandom_range(NUM_TENANTS - 1));
    value.index = ring_idx_t'($urandom);
    value.opcode = opcodes[$urandom_range(5)];
    value.seq = 16'($urandom);
    value.status = statuses[$urandom_range(7)];
    value.length = len_t'($urandom);
    return value;
  endfunction

  // Take an outcome: reserve its ring entry
  function automatic void take_done(done_t value);
    issued_t item;
    tenant_t t;
    t = value.tenant;
    item.tenant = t;
    item.status = value.status;
    item.addr = cq_base[t] + addr_t'(alloc_tail[t]) * CPL_BYTES;
    item.entry = '0;
    item.entry.index = 16'(value.index);
    item.entry.status = value.status;
    item.entry.opcode = value.opcode;
    item.entry.seq = value.seq;
    item.entry.length = value.length;
    item.entry.flags[CPL_FLAG_PHASE] = !alloc_phase[t];
    item.acked = 1'b0;
    item.failed = 1'b0;
    issued.push_back(item);
    accepted++;
    if (alloc_tail[t] == cq_mask[t]) begin
      alloc_tail[t] = '0;
      alloc_phase[t] = !alloc_phase[t];
      wraps++;
    end else begin
      alloc_tail[t] = alloc_tail[t] + 1'b1;
    end
  endfunction

  // Check the bytes under the strobes of a one-beat write
  function automatic bit beat_matches(wr_req_t req, wr_beat_t beat, addr_t at, int unsigned bytes,
                                      logic [127:0] value);
    addr_t lane_base;
    int unsigned first;
    bit good;
    lane_base = {req.addr[AXI_ADDR_W-1:5], 5'b0};
    first = int'(req.addr[4:0]);
    good = (req.beats_m1 == '0) && (beat.last === 1'b1);
    for (int b = 0; b < AXI_STRB_W; b++) begin
      addr_t byte_addr;
      bit inside_write;
      byte_addr = lane_base + addr_t'(b);
      inside_write = (byte_addr >= at) && (byte_addr < at + addr_t'(bytes));
      if (beat.strb[b] !== inside_write) good = 1'b0;
      if (inside_write) begin
        if (b < first) good = 1'b0;
        if (beat.data[b*8+:8] !== value[(byte_addr-at)*8+:8]) good = 1'b0;
      end
    end
    return good;
  endfunction

  // Judge one completed write against the model
  function automatic void check_write(wr_req_t req, wr_beat_t beat);
    owed_t item;
    item.cookie = req.cookie;
    item.due = cycle + $urandom_range(($urandom_range(3) == 0) ? 60 : 8, 1);
    item.err = ($urandom_range(99) < ErrorPercent);
    item.sent = 1'b0;
    if (req.addr >= MsiRegion) begin
      msi_t want;
      msi_writes++;
      if (msi_expected.size() == 0) begin
        $error("cpl: MSI write to 0x%0h with none due", req.addr);
        errors++;
        return;
      end
      want = msi_expected.pop_front();
      if (!beat_matches(req, beat, want.addr, 4, 128'(want.data))) begin
        $error("cpl: MSI write to 0x%0h strobes %h data %h, expected %h at 0x%0h", req.addr,
               beat.strb, beat.data, want.data, want.addr);
        errors++;
      end
      item.msi = 1'b1;
      item.tenant = want.tenant;
    end else begin
      issued_t want;
      entry_writes++;
      if (write_next >= issue_base + issued.size()) begin
        $error("cpl: completion write to 0x%0h with no entry due", req.addr);
        errors++;
        return;
      end
      want = issued[write_next-issue_base];
      if (!beat_matches(req, beat, want.addr, CPL_BYTES, want.entry)) begin
        $error("cpl: completion write to 0x%0h (last %0b) strobes %h data %h, expected %h at 0x%0h",
               req.addr, beat.last, beat.strb, beat.data, want.entry, want.addr);
        errors++;
      end
      item.msi = 1'b0;
      item.tenant = want.tenant;
      item.issue = write_next;
      write_next++;
    end
    owed.push_back(item);
  endfunction

  // Check the ring outputs, retire, take responses and handshakes, then drive
  initial begin
    bit has_req;
    void'($urandom(plusarg_seed()));
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        continue;
      end

      // Skip the tail check while a ring restart takes effect
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if ((settle == 0) && (cq_tail[t] !== pub_tail[t])) begin
          $error("cpl: tenant %0d CQ_TAIL %0d, expected %0d", t, cq_tail[t], pub_tail[t]);
          errors++;
        end
      end
      if (cpl_error !== want_cpl_error) begin
        $error("cpl: completion errors %h, expected %h", cpl_error, want_cpl_error);
        errors++;
      end
      if (msi_error !== want_msi_error) begin
        $error("cpl: MSI errors %h, expected %h", msi_error, want_msi_error);
        errors++;
      end
      want_cpl_error = '0;
      want_msi_error = '0;
      if (settle != 0) settle--;

      // The unit is busy from taking an outcome to the response of its entry and of its MSI,
      // and idle two cycles after the last of them
      if (work_last) begin
        busy_checks++;
        if (busy !== 1'b1) begin
          $error("cpl: busy low with an entry or an MSI not yet written");
          errors++;
        end
      end else if (quiet_for >= 2) begin
        idle_checks++;
        if (busy !== 1'b0) begin
          $error("cpl: busy high with no entry or MSI left to write");
          errors++;
        end
      end

      // Retire in issue order once the head's response is in
      if (retire_valid === 1'b1) begin
        issued_t head;
        if ((issued.size() == 0) || !issued[0].acked) begin
          $error("cpl: retire of tenant %0d before its write response", retire_tenant);
          errors++;
        end else begin
          head = issued.pop_front();
          issue_base++;
          retired++;
          last_progress = cycle;
          if (retire_tenant !== head.tenant) begin
            $error("cpl: retired tenant %0d, expected %0d", retire_tenant, head.tenant);
            errors++;
          end
          if ((written !== !head.failed) ||
              (written_error !== (!head.failed && (head.status != ST_OK)))) begin
            $error("cpl: written %0b, written_error %0b for status %0d, failed %0b", written,
                   written_error, head.status, head.failed);
            errors++;
          end
          pub_tail[head.tenant] = (pub_tail[head.tenant] + 1'b1) & cq_mask[head.tenant];
          if (head.failed) begin
            want_cpl_error[head.tenant] = 1'b1;
          end else if (msi_addr[head.tenant] != '0) begin
            msi_expected.push_back('{head.tenant, msi_addr[head.tenant], msi_data[head.tenant]});
          end
        end
      end else if ((written !== 1'b0) || (written_error !== 1'b0)) begin
        $error("cpl: written pulse without a retire");
        errors++;
      end
      if ((issued.size() != 0) && issued[0].acked && (retire_valid !== 1'b1)) begin
        head_acked_for++;
        if (head_acked_for > RetireLimit) begin
          $error("cpl: head entry answered %0d cycles ago and not retired", head_acked_for);
          errors++;
        end
      end else begin
        head_acked_for = 0;
      end

      // Record the response given this cycle
      if (wr_rsp_valid) begin
        owed_t answered;
        int found;
        found = -1;
        foreach (owed[i]) begin
          if ((found < 0) && owed[i].sent) found = i;
        end
        if (found < 0) begin
          $fatal(1, "tb_cpl: response given for no write");
        end
        answered = owed[found];
        owed.delete(found);
        if (answered.msi) begin
          if (answered.err) begin
            want_msi_error[answered.tenant] = 1'b1;
            msi_failures++;
          end
        end else begin
          issued[answered.issue-issue_base].acked = 1'b1;
          issued[answered.issue-issue_base].failed = answered.err;
          if (answered.err) failed_writes++;
        end
      end

      // Outcomes taken
      for (int s = 0; s < Sources; s++) begin
        if (done_valid[s] && done_ready[s]) begin
          take_done(done[s]);
          to_send[s]--;
          last_progress = cycle;
        end
      end

      // Writes taken
      if (wr_req_valid && wr_req_ready) begin
        requests.push_back(wr_req);
      end
      if (wr_beat_valid && wr_beat_ready) begin
        if (requests.size() == 0) begin
          $error("cpl: write beat ahead of its request");
          errors++;
        end else begin
          check_write(requests.pop_front(), wr_beat);
        end
      end

      // Answer one due write, oldest due first, in any order of issue
      wr_rsp_valid <= 1'b0;
      for (int i = 0; i < owed.size(); i++) begin
        if (owed[i].due <= cycle) begin
          wr_rsp_valid <= 1'b1;
          wr_rsp.cookie <= owed[i].cookie;
          wr_rsp.err <= owed[i].err;
          owed[i].due = 32'hffff_ffff;
          owed[i].sent = 1'b1;
          break;
        end
      end

      // Drive outcomes and ready signals
      if ((cycle % 700) == 0) begin
        req_rate = $urandom_range(100, 20);
        beat_rate = $urandom_range(100, 20);
        send_rate = $urandom_range(100, 10);
        // Pause the sources now and then, so that the unit drains and must show idle
        if ($urandom_range(3) == 0) pause_until = cycle + $urandom_range(300, 100);
      end
      for (int s = 0; s < Sources; s++) begin
        if (!done_valid[s] || done_ready[s]) begin
          if ((to_send[s] != 0) && (cycle >= pause_until) && ($urandom_range(99) < send_rate)) begin
            done_valid[s] <= 1'b1;
            done[s] <= random_done(s);
          end else begin
            done_valid[s] <= 1'b0;
          end
        end
      end
      wr_req_ready <= ($urandom_range(99) < req_rate);
      wr_beat_ready <= ($urandom_range(99) < beat_rate);

      work_last = (issued.size() != 0) || (msi_expected.size() != 0) || (owed.size() != 0) ||
                  (requests.size() != 0);
      quiet_for = work_last ? 0 : quiet_for + 1;
    end
  end

  // Run the phases, each with new ring sizes, then judge
  initial begin
    $display("tb_cpl: seed %0d", plusarg_seed());
    cq_mask = '0;
    #1 new_settings();
    repeat (4) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    for (int p = 0; p < Phases; p++) begin
      for (int s = 0; s < Sources; s++) begin
        to_send[s] = PhaseCommands / Sources;
      end
      wait ((to_send.sum() == 0) && (issued.size() == 0) && (msi_expected.size() == 0) &&
            (owed.size() == 0));
      repeat (4) @(posedge clk_i);
      $display("tb_cpl: phase %0d done at cycle %0d, %0d accepted, %0d retired, %0d MSIs", p, cycle,
               accepted, retired, msi_writes);
      #1 new_settings();
      repeat (2) @(posedge clk_i);
    end
    repeat (4) @(posedge clk_i);
    judge();
  end

  task automatic judge();
    $display("tb_cpl: %0d entries, %0d entry writes, %0d MSI writes, %0d failed, %0d MSI failed, %0d wraps",
             retired, entry_writes, msi_writes, failed_writes, msi_failures, wraps);
    if (retired != Phases * (PhaseCommands / Sources) * Sources) begin
      $display("FAIL tb_cpl: %0d entries retired", retired);
      errors++;
    end
    if ((failed_writes == 0) || (msi_failures == 0) || (wraps < 100)) begin
      $display("FAIL tb_cpl: no failed writes, no failed MSIs or too few ring wraps");
      errors++;
    end
    $display("tb_cpl: busy checked high in %0d cycles and low in %0d", busy_checks, idle_checks);
    if ((busy_checks == 0) || (idle_checks == 0)) begin
      $display("FAIL tb_cpl: busy was not checked both ways");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_cpl");
    end else begin
      $display("FAIL tb_cpl: %0d errors", errors);
      $fatal(1, "tb_cpl failed");
    end
    $finish;
  endtask

  // Count cycles and watch for a hang
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "tb_cpl: watchdog expired");
    end
    if ((cycle - last_progress) > StallLimit) begin
      $fatal(1, "tb_cpl: no progress for %0d cycles", StallLimit);
    end
  end

endmodule
