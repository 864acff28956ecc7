// Block-table cache unit test

module tb_bt_cache;
  import yr_pkg::*;

  localparam int unsigned NumClients = 2;
  localparam int unsigned Lines = MAX_SEQ_PAGES / BT_LINE_ENTRIES;
  localparam int unsigned SetMask = BT_SETS - 1;
  localparam int unsigned LiveTarget = 12;
  localparam int unsigned RandomSeqLimit = 480;
  localparam int unsigned FillerSeqBase = 500;
  localparam int unsigned FillerSeqs = 8;
  localparam int unsigned FillerSlotBase = 1000;
  localparam int unsigned PhaseCycles = 60000;
  localparam int unsigned ResetOffset = 33000;
  localparam int unsigned RecentWrites = 64;
  localparam int unsigned SettingCycles = 1200;
  localparam int unsigned StormCycles = 500;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned StallLimit = 6000;
  localparam int unsigned ProbeLimit = 64;
  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned DirectedWait = 3000;
  localparam int unsigned SlotGuard = 48;
  localparam addr_t TableBase = 40'h20_0000_0000;
  localparam int unsigned FailedTenants = 8;
  localparam int unsigned FailedSeqBase = 40;
  localparam int unsigned FailedSlotBase = 140;
  localparam int HealthySeq = 48;
  localparam int SecondFailedSeq = 49;
  localparam int unsigned BusyFallLimit = 12;

  typedef logic [BT_LINE_BITS-1:0] line_data_t;

  typedef struct {
    bit valid;
    bit accepted;
    bit write;
    bit no_fill;
    int seq;
    int block;
    page_t page;
    int tag;
    longint unsigned start;
  } access_t;

  typedef struct {
    int seq;
    int slot;
    int line;
    longint unsigned cycle;
    logic [BT_LINE_BITS-1:0] old_line;
  } write_back_t;

  typedef struct {
    int seq;
    longint unsigned cycle;
  } fault_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  longint unsigned cycle = 0;
  tenant_t [NUM_SEQS-1:0] seq_tenant = '0;
  int unsigned errors = 0;

  // Ports of the cache
  logic [NumClients-1:0] req_valid = '0;
  bt_req_t [NumClients-1:0] req = '0;
  logic [NumClients-1:0] req_ready;
  logic [NumClients-1:0] rsp_valid;
  bt_rsp_t rsp;
  logic [NumClients-1:0] rsp_ready = '0;
  logic touch_valid = 1'b0;
  bt_touch_t touch = '0;
  logic touch_fault;
  logic probe_valid = 1'b0;
  bt_probe_req_t probe = '0;
  logic probe_ready;
  logic probe_rsp_valid;
  bt_probe_rsp_t probe_rsp;
  logic walk_active = 1'b0;
  seq_t walk_seq = '0;
  seq_t wb_query_seq = '0;
  logic wb_pending;
  logic wb_fault;
  seq_t wb_fault_seq;
  logic busy;
  logic fill_req_valid;
  rd_req_t fill_req;
  logic fill_req_ready;
  logic fill_word_valid = 1'b0;
  rd_word_t fill_word = '0;
  logic fill_word_ready;
  logic wb_req_valid;
  wr_req_t wb_req;
  logic wb_req_ready;
  logic wb_beat_valid;
  wr_beat_t wb_beat;
  logic wb_beat_ready;
  logic wb_rsp_valid;
  wr_rsp_t wb_rsp;

  // AXI side of the memory
  logic awready;
  logic wready;
  logic bvalid;
  logic [TENANT_W-1:0] bid;
  logic [1:0] bresp;
  logic arready;
  logic rvalid;
  logic [AXI_RID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  always #5 clk_i = ~clk_i;

  yr_bt_cache #(
      .NUM_CLIENTS(NumClients)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .table_base_i     (TableBase),
      .seq_tenant_i     (seq_tenant),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .req_ready_o      (req_ready),
      .rsp_valid_o      (rsp_valid),
      .rsp_o            (rsp),
      .rsp_ready_i      (rsp_ready),
      .touch_valid_i    (touch_valid),
      .touch_i          (touch),
      .touch_fault_o    (touch_fault),
      .probe_valid_i    (probe_valid),
      .probe_i          (probe),
      .probe_ready_o    (probe_ready),
      .probe_rsp_valid_o(probe_rsp_valid),
      .probe_rsp_o      (probe_rsp),
      .walk_active_i    (walk_active),
      .walk_seq_i       (walk_seq),
      .wb_query_seq_i   (wb_query_seq),
      .wb_pending_o     (wb_pending),
      .wb_fault_o       (wb_fault),
      .wb_fault_seq_o   (wb_fault_seq),
      .busy_o           (busy),
      .fill_req_valid_o (fill_req_valid),
      .fill_req_o       (fill_req),
      .fill_req_ready_i (fill_req_ready),
      .fill_word_valid_i(fill_word_valid),
      .fill_word_i      (fill_word),
      .fill_word_ready_o(fill_word_ready),
      .wb_req_valid_o   (wb_req_valid),
      .wb_req_o         (wb_req),
      .wb_req_ready_i   (wb_req_ready),
      .wb_beat_valid_o  (wb_beat_valid),
      .wb_beat_o        (wb_beat),
      .wb_beat_ready_i  (wb_beat_ready),
      .wb_rsp_valid_i   (wb_rsp_valid),
      .wb_rsp_i         (wb_rsp)
  );

  yr_axi_mem #(
      .ARID_W(AXI_RID_W),
      .AWID_W(TENANT_W)
  ) u_mem (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .m_axi_awvalid_i(wb_req_valid),
      .m_axi_awready_o(awready),
      .m_axi_awid_i(wb_req.cookie[TENANT_W-1:0]),
      .m_axi_awaddr_i(wb_req.addr),
      .m_axi_awlen_i(AXI_LEN_W'(wb_req.beats_m1)),
      .m_axi_awsize_i(AXI_SIZE_32B),
      .m_axi_awburst_i(AXI_BURST_INCR),
      .m_axi_wvalid_i(wb_beat_valid),
      .m_axi_wready_o(wready),
      .m_axi_wdata_i(wb_beat.data),
      .m_axi_wstrb_i(wb_beat.strb),
      .m_axi_wlast_i(wb_beat.last),
      .m_axi_bvalid_o(bvalid),
      .m_axi_bready_i(1'b1),
      .m_axi_bid_o(bid),
      .m_axi_bresp_o(bresp),
      .m_axi_arvalid_i(fill_req_valid),
      .m_axi_arready_o(arready),
      .m_axi_arid_i('0),
      .m_axi_araddr_i(fill_req.addr),
      .m_axi_arlen_i(AXI_LEN_W'(fill_req.beats_m1)),
      .m_axi_arsize_i(AXI_SIZE_32B),
      .m_axi_arburst_i(AXI_BURST_INCR),
      .m_axi_rvalid_o(rvalid),
      .m_axi_rready_i(1'b1),
      .m_axi_rid_o(rid),
      .m_axi_rdata_o(rdata),
      .m_axi_rresp_o(rresp),
      .m_axi_rlast_o(rlast)
  );

  // The write port hands back the B with the cookie, here used as the AXI ID
  assign wb_req_ready = awready;
  assign wb_beat_ready = wready;
  assign wb_rsp_valid = bvalid;
  assign wb_rsp = '{cookie: WR_COOKIE_W'(bid), err: (bresp != AXI_RESP_OKAY)};
  assign fill_req_ready = arready;

  // Reference model: the newest value of every written entry
  page_t model_page[int];
  bit line_written[int];
  int slot_of[int];
  int owner_of_slot[int];
  longint unsigned slot_freed_at[int];
  int live_list[$];
  int hot_base[int];
  bit write_lock[int];
  bit access_lock[int];
  bit faulted[int];
  int tenant_of[int];
  int failed_fills[int];
  int recent_writes[$];

  // Client state
  access_t inflight[NumClients];
  access_t directed_q[NumClients][$];
  int completed_tag[NumClients];
  bt_rsp_t last_rsp[NumClients];
  bit hold_rsp[NumClients];
  int next_tag = 0;
  bit random_on = 1'b0;
  int unsigned client_rate = 40;
  int unsigned write_pct = 35;
  int unsigned rsp_ready_pct = 85;

  // Bus monitors
  write_back_t aw_open[int];
  int aw_seen[int];
  int b_seen[int];
  fault_t expected_faults[$];
  longint unsigned touch_fault_due[$];
  longint unsigned query_since = 0;
  int unsigned error_fills = 0;
  int unsigned err_responses = 0;
  int filler_next[int];

  // Statistics
  int unsigned responses = 0;
  int unsigned checked_reads = 0;
  int unsigned writes_done = 0;
  int unsigned probes_done = 0;
  int unsigned probe_hits = 0;
  int unsigned walks_done = 0;
  int unsigned faulted_walks = 0;
  int unsigned refusals = 0;
  int unsigned arounds = 0;
  int unsigned frees_done = 0;
  int unsigned drops_seen = 0;
  int unsigned lines_checked = 0;
  int unsigned write_backs = 0;
  int unsigned faults_seen = 0;
  int unsigned held_events = 0;
  int unsigned blocked_installs = 0;
  int unsigned stuck_reads = 0;
  int unsigned parks = 0;
  int unsigned under_miss = 0;
  int unsigned max_probe_latency = 0;
  int unsigned min_rsp_latency = 1000;
  int unsigned resets_done = 0;
  int unsigned fill_reqs = 0;
  addr_t last_fill_addr = '0;
  int unsigned touches_sent = 0;
  int unsigned touch_fills = 0;
  int unsigned touch_hits = 0;
  int unsigned touch_faults = 0;
  int unsigned busy_cycles = 0;
  int unsigned busy_falls = 0;
  int unsigned busy_misses = 0;
  int unsigned busy_stuck = 0;

  function automatic int unsigned plusarg_seed();
    int unsigned value;
    if (!$value$plusargs("seed=%d", value)) begin
      value = 1;
    end
    return value;
  endfunction

  function automatic addr_t line_addr(int slot, int line);
    return TableBase + (addr_t'(slot) << 12) + (addr_t'(line) << 5);
  endfunction

  function automatic int entry_key(int seq, int block);
    return seq * MAX_SEQ_PAGES + block;
  endfunction

  function automatic int line_key(int seq, int line);
    return seq * Lines + line;
  endfunction

  function automatic int set_of(int seq, int line);
    return (line ^ seq) & SetMask;
  endfunction

  function automatic line_data_t memory_line(int seq, int line);
    return u_mem.peek(line_addr(slot_of[seq], line));
  endfunction

  // Compare the known entries of a line with the model
  function automatic void check_line(string what, int seq, int line, line_data_t data);
    lines_checked++;
    for (int e = 0; e < BT_LINE_ENTRIES; e++) begin
      int key;
      key = entry_key(seq, line * BT_LINE_ENTRIES + e);
      if (model_page.exists(key) && (data[e*PAGE_W+:PAGE_W] !== model_page[key])) begin
        $error("%s: seq %0d line %0d entry %0d holds %h, expected %h", what, seq, line, e,
               data[e*PAGE_W+:PAGE_W], model_page[key]);
        errors++;
      end
    end
  endfunction

  // Tenants of the directed sequences, chosen so that cases which need two tenants get them
  function automatic int directed_tenant(int seq);
    if (seq >= FillerSeqBase) return 0;
    if ((seq >= FailedSeqBase) && (seq < FailedSeqBase + FailedTenants)) begin
      return NUM_TENANTS - FailedTenants + (seq - FailedSeqBase);
    end
    case (seq)
      10: return 1;
      11: return 2;
      12: return 3;
      13: return 4;
      14: return 5;
      15: return 6;
      16: return 7;
      HealthySeq: return 3;
      SecondFailedSeq: return NUM_TENANTS - FailedTenants;
      default: return 7;
    endcase
  endfunction

  function automatic bit tenant_faulted(int tenant);
    foreach (faulted[q]) begin
      if (tenant_of.exists(q) && (tenant_of[q] == tenant)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Sequences, their tenants and their table slots
  function automatic void adopt_seq(int seq, int slot, bit random_traffic);
    if (!tenant_of.exists(seq)) begin
      tenant_of[seq] = random_traffic ? $urandom_range(NUM_TENANTS - 1) : directed_tenant(seq);
    end
    seq_tenant[seq] = tenant_t'(tenant_of[seq]);
    slot_of[seq] = slot;
    owner_of_slot[slot] = seq;
    slot_freed_at.delete(slot);
    hot_base[seq] = $urandom_range(Lines - 1);
    if (random_traffic) live_list.push_back(seq);
  endfunction

  function automatic bit seq_in_use(int seq);
    return slot_of.exists(seq);
  endfunction

  function automatic bit slot_usable(int slot);
    if (owner_of_slot.exists(slot)) return 1'b0;
    if (slot_freed_at.exists(slot) && (cycle < slot_freed_at[slot] + SlotGuard)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void create_random_seq(int prefer_slot);
    int seq;
    int slot;
    do begin
      seq = $urandom_range(RandomSeqLimit - 1);
    end while (seq_in_use(
        seq
    ));
    if ((prefer_slot >= 0) && slot_usable(prefer_slot)) begin
      slot = prefer_slot;
    end else begin
      do begin slot = $urandom_range(FillerSlotBase - 1);
          end while (!slot_usable(slot));
    end
    adopt_seq(seq, slot, 1'b1);
  endfunction

  function automatic void forget_seq(int seq);
    int slot;
    slot = slot_of[seq];
    for (int b = 0; b < MAX_SEQ_PAGES; b++) model_page.delete(entry_key(seq, b));
    for (int l = 0; l < Lines; l++) line_written.delete(line_key(seq, l));
    foreach (live_list[i]) begin
      if (live_list[i] == seq) begin
        live_list.delete(i);
        break;
      end
    end
    owner_of_slot.delete(slot);
    slot_freed_at[slot] = cycle;
    slot_of.delete(seq);
    hot_base.delete(seq);
    write_lock.delete(seq);
    access_lock.delete(seq);
    faulted.delete(seq);
    tenant_of.delete(seq);
  endfunction

  // Drop everything the engine forgets in a reset and start from fresh tables
  function automatic void rebuild_after_reset();
    int keep[$];
    keep = live_list;
    model_page.delete();
    line_written.delete();
    slot_of.delete();
    owner_of_slot.delete();
    slot_freed_at.delete();
    hot_base.delete();
    write_lock.delete();
    access_lock.delete();
    faulted.delete();
    live_list.delete();
    foreach (keep[i]) begin
      int slot;
      do begin
        slot = $urandom_range(FillerSlotBase - 1);
      end while (!slot_usable(
          slot
      ));
      adopt_seq(keep[i], slot, 1'b1);
    end
    foreach (inflight[c]) inflight[c].valid = 1'b0;
    foreach (directed_q[c]) directed_q[c].delete();
    aw_open.delete();
    expected_faults.delete();
    touch_fault_due.delete();
    failed_fills.delete();
    fill_keys.delete();
    fill_touch.delete();
  endfunction

  // Client requests
  function automatic bt_req_t to_req(access_t a);
    bt_req_t r;
    r = '0;
    if (a.valid && slot_of.exists(a.seq)) begin
      r.write = a.write;
      r.no_fill = a.no_fill;
      r.seq = seq_t'(a.seq);
      r.slot = slot_t'(slot_of[a.seq]);
      r.block = block_t'(a.block);
      r.page = a.page;
    end
    return r;
  endfunction

  function automatic bit pick_access(int c, output access_t a);
    a = '{default: 0};
    for (int attempt = 0; attempt < 8; attempt++) begin
      int seq;
      int line;
      int block;
      bit clash;
      bit shared_line;
      if (live_list.size() == 0) return 1'b0;
      a.write = ($urandom_range(99) < write_pct);
      if (!a.write && (recent_writes.size() != 0) && ($urandom_range(1) == 1)) begin
        int key;
        key   = recent_writes[$urandom_range(recent_writes.size()-1)];
        seq   = key / MAX_SEQ_PAGES;
        block = key % MAX_SEQ_PAGES;
        line  = block / BT_LINE_ENTRIES;
        if (!model_page.exists(key)) continue;
      end else begin
        seq = live_list[$urandom_range(live_list.size()-1)];
        if ($urandom_range(99) < 75) begin
          line = (hot_base[seq] + $urandom_range(5)) % Lines;
        end else begin
          line = $urandom_range(Lines - 1);
        end
        block = line * BT_LINE_ENTRIES + $urandom_range(BT_LINE_ENTRIES - 1);
      end
      if (access_lock.exists(seq)) continue;
      if (write_lock.exists(seq) || faulted.exists(seq)) a.write = 1'b0;
      clash = 1'b0;
      shared_line = 1'b0;
      for (int d = 0; d < NumClients; d++) begin
        if ((d != c) && inflight[d].valid && (inflight[d].seq == seq) &&
            (inflight[d].block / BT_LINE_ENTRIES == line)) begin
          shared_line = 1'b1;
          if ((inflight[d].block == block) && (a.write || inflight[d].write)) clash = 1'b1;
        end
      end
      if (clash) continue;
      a.valid = 1'b1;
      a.seq = seq;
      a.block = block;
      a.page = page_t'($urandom);
      a.no_fill = a.write && !shared_line && !line_written.exists(line_key(seq, line)) &&
          ($urandom_range(1) == 1);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void take_response(int c, bt_rsp_t r);
    access_t a;
    int key;
    a = inflight[c];
    if (!a.valid || !a.accepted) begin
      $error("client %0d: response with no request", c);
      errors++;
      return;
    end
    responses++;
    if (cycle - a.start < min_rsp_latency) min_rsp_latency = int'(cycle - a.start);
    key = entry_key(a.seq, a.block);
    if (r.err) begin
      int line;
      line = line_key(a.seq, a.block / BT_LINE_ENTRIES);
      err_responses++;
      if (failed_fills.exists(line) && (failed_fills[line] != 0)) begin
        failed_fills[line]--;
      end else if (a.write && tenant_faulted(tenant_of[a.seq])) begin
        refusals++;
      end else begin
        $error(
            "client %0d: %s of seq %0d block %0d (tenant %0d) failed with no failed fill and no failed line of its tenant",
            c, a.write ? "write" : "read", a.seq, a.block, tenant_of[a.seq]);
        errors++;
      end
    end else if (a.write) begin
      writes_done++;
      if (r.page !== a.page) begin
        $error("client %0d: write of seq %0d block %0d answered %h, wrote %h", c, a.seq, a.block,
               r.page, a.page);
        errors++;
      end
      model_page[key] = a.page;
      line_written[line_key(a.seq, a.block/BT_LINE_ENTRIES)] = 1'b1;
      recent_writes.push_back(key);
      if (recent_writes.size() > RecentWrites) void'(recent_writes.pop_front());
    end else if (model_page.exists(key)) begin
      checked_reads++;
      if (r.page !== model_page[key]) begin
        $error("client %0d: read of seq %0d block %0d gave %h, expected %h", c, a.seq, a.block,
               r.page, model_page[key]);
        errors++;
      end
    end
    if ((u_dut.miss_state_q != '0) && (u_dut.miss_op_q.client != 1'(c))) under_miss++;
    if (a.tag != 0) begin
      last_rsp[c] = r;
      completed_tag[c] = a.tag;
    end
    inflight[c].valid = 1'b0;
  endfunction

  // Drive both clients: directed requests first, then random ones
  initial begin
    foreach (inflight[c]) begin
      inflight[c].valid = 1'b0;
      completed_tag[c]  = 0;
    end
    forever begin
      @(posedge clk_i);
      for (int c = 0; c < NumClients; c++) begin
        access_t next;
        if (rst_ni) begin
          if (req_valid[c] && req_ready[c]) begin
            inflight[c].accepted = 1'b1;
            inflight[c].start = cycle;
          end
          if (rsp_valid[c] && rsp_ready[c]) take_response(c, rsp);
        end
        if (!inflight[c].valid) begin
          if (directed_q[c].size() != 0) begin
            inflight[c] = directed_q[c].pop_front();
          end else if (rst_ni && random_on && ($urandom_range(
                  99
              ) < client_rate) && pick_access(
                  c, next
              )) begin
            inflight[c] = next;
          end
        end
        req_valid[c] <= inflight[c].valid && !inflight[c].accepted;
        req[c] <= to_req(inflight[c]);
        rsp_ready[c] <= ($urandom_range(99) < rsp_ready_pct) && !hold_rsp[c];
      end
    end
  end

  function automatic int queue_access(int c, bit write, bit no_fill, int seq, int block,
                                      page_t page);
    access_t a;
    a = '{default: 0};
    a.valid = 1'b1;
    a.write = write;
    a.no_fill = no_fill;
    a.seq = seq;
    a.block = block;
    a.page = page;
    a.tag = ++next_tag;
    directed_q[c].push_back(a);
    return a.tag;
  endfunction

  task automatic access (int c, bit write, bit no_fill, int seq, int block, page_t page,
                         output bt_rsp_t answer);
    int tag;
    tag = queue_access(c, write, no_fill, seq, block, page);
    wait (completed_tag[c] == tag);
    answer = last_rsp[c];
  endtask

  // Feed fill reads back as read-path words, remembering the line of each
  rd_word_t fill_queue[$];
  int fill_keys[$];
  bit fill_touch[$];

  initial begin
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        fill_queue.delete();
        fill_keys.delete();
        fill_touch.delete();
        fill_word_valid <= 1'b0;
        continue;
      end
      if (fill_req_valid && fill_req_ready) begin
        int slot;
        slot = int'((fill_req.addr - TableBase) >> 12);
        fill_keys.push_back(owner_of_slot.exists(slot) ? line_key(
                            owner_of_slot[slot], int'(fill_req.addr[11:5])) : -1);
        fill_touch.push_back(u_dut.miss_op_q.touch);
        fill_reqs++;
        last_fill_addr = fill_req.addr;
        if (u_dut.miss_op_q.touch) touch_fills++;
      end
      if (fill_word_valid && fill_word_ready) begin
        // A touch's failed fill answers no client and owes a fault pulse instead
        if (fill_queue[0].err) begin
          error_fills++;
          if (fill_touch[0]) begin
            touch_fault_due.push_back(cycle);
          end else if (fill_keys[0] >= 0) begin
            if (!failed_fills.exists(fill_keys[0])) failed_fills[fill_keys[0]] = 0;
            failed_fills[fill_keys[0]]++;
          end
        end
        void'(fill_queue.pop_front());
        void'(fill_keys.pop_front());
        void'(fill_touch.pop_front());
      end
      if (rvalid) begin
        rd_word_t word;
        for (int i = 0; i < ROB_WORD_W / 32; i++) word.data[i*32+:32] = $urandom;
        word.data[AXI_DATA_W-1:0] = rdata;
        word.beats_m1 = '0;
        word.last = 1'b1;
        word.err = (rresp != AXI_RESP_OKAY);
        if (!rlast) begin
          $error("fill read of more than one beat");
          errors++;
        end
        fill_queue.push_back(word);
      end
      fill_word_valid <= (fill_queue.size() != 0);
      if (fill_queue.size() != 0) fill_word <= fill_queue[0];
    end
  end

  // Watch write-backs, faults, pending flags and the ports in reset
  initial begin
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        if ((req_ready != '0) || probe_ready || fill_word_ready || (rsp_valid != '0) ||
            probe_rsp_valid || fill_req_valid || wb_req_valid || wb_beat_valid || wb_fault ||
            touch_fault) begin
          $error("cache handshake in reset");
          errors++;
        end
        continue;
      end

      if (wb_req_valid && wb_req_ready) begin
        write_back_t wb;
        int slot;
        slot = int'((wb_req.addr - TableBase) >> 12);
        wb.slot = slot;
        wb.line = int'(wb_req.addr[11:5]);
        wb.cycle = cycle;
        wb.old_line = u_mem.peek(wb_req.addr);
        if ((wb_req.addr < TableBase) || (wb_req.addr[4:0] != '0) || (wb_req.beats_m1 != '0)) begin
          $error("write-back to 0x%0h of %0d beats", wb_req.addr, wb_req.beats_m1 + 1);
          errors++;
        end
        if (!owner_of_slot.exists(slot)) begin
          $error("write-back to table slot %0d that no sequence holds", slot);
          errors++;
          wb.seq = -1;
        end else begin
          wb.seq = owner_of_slot[slot];
        end
        foreach (aw_open[k]) begin
          if ((aw_open[k].slot == wb.slot) && (aw_open[k].line == wb.line)) begin
            $error("second write-back of slot %0d line %0d before the B of the first", wb.slot,
                   wb.line);
            errors++;
          end
        end
        aw_open[int'(wb_req.cookie)] = wb;
        if (wb.seq >= 0) aw_seen[line_key(wb.seq, wb.line)]++;
        write_backs++;
      end

      if (wb_rsp_valid) begin
        if (!aw_open.exists(int'(wb_rsp.cookie))) begin
          $error("B for cookie %0d with no write-back open", wb_rsp.cookie);
          errors++;
        end else begin
          write_back_t wb;
          wb = aw_open[int'(wb_rsp.cookie)];
          aw_open.delete(int'(wb_rsp.cookie));
          if (wb.seq >= 0) begin
            b_seen[line_key(wb.seq, wb.line)]++;
            if (walk_active && (int'(walk_seq) == wb.seq)) held_events++;
            if (wb_rsp.err) begin
              // Undo the write, as a memory that refused it would
              u_mem.preload(line_addr(wb.slot, wb.line), wb.old_line);
              expected_faults.push_back('{seq: wb.seq, cycle: cycle});
              faulted[wb.seq] = 1'b1;
            end
          end
        end
      end

      if (wb_fault) begin
        faults_seen++;
        if ((expected_faults.size() == 0) || (expected_faults[0].seq != int'(wb_fault_seq))) begin
          $error("table fault reported for seq %0d without a failed write-back", wb_fault_seq);
          errors++;
        end else begin
          void'(expected_faults.pop_front());
        end
      end
      if ((expected_faults.size() != 0) && (cycle > expected_faults[0].cycle + 3)) begin
        $error("no table fault for seq %0d after its failed write-back", expected_faults[0].seq);
        errors++;
        void'(expected_faults.pop_front());
      end

      if (touch_fault) begin
        touch_faults++;
        if (touch_fault_due.size() == 0) begin
          $error("touch fault reported without a failed touch fill");
          errors++;
        end else begin
          void'(touch_fault_due.pop_front());
        end
      end
      if ((touch_fault_due.size() != 0) && (cycle > touch_fault_due[0] + 3)) begin
        $error("no touch fault after a touch's failed fill at cycle %0d", touch_fault_due[0]);
        errors++;
        void'(touch_fault_due.pop_front());
      end

      if (cycle > query_since + 2) begin
        foreach (aw_open[k]) begin
          if ((aw_open[k].seq == int'(wb_query_seq)) && (aw_open[k].cycle < cycle) && !wb_pending)
          begin
            $error("wb_pending low for seq %0d with the write-back of line %0d open", wb_query_seq,
                   aw_open[k].line);
            errors++;
          end
        end
      end

      if (u_dut.c_valid_q && (u_dut.c_q.op.kind == u_dut.KIND_TOUCH) && !u_dut.c_q.start_miss)
        touch_hits++;
      if (u_dut.c_valid_q && u_dut.c_q.install_blocked) blocked_installs++;
      if (u_dut.c_valid_q && u_dut.c_q.park) parks++;
      if (u_dut.c_valid_q && u_dut.c_q.around) arounds++;
      if (u_dut.b_valid_q && (u_dut.b_op_q.kind == u_dut.KIND_INSTALL) && !u_dut.b_op_q.write &&
          !u_dut.miss_err_q && !u_dut.miss_cancel_q && u_dut.victim_stuck)
        stuck_reads++;
    end
  end

  // Hold busy high while a fill or write-back is out at the ports, and drop it soon after the last
  // one ends. Touches, client accesses and walks restart the count, because a held touch, a client
  // miss without a fill or an install blocked behind a walk keeps busy high with the ports quiet.
  initial begin
    int unsigned fills_out;
    int unsigned writes_out;
    int unsigned quiet;
    bit outstanding;
    bit watching;
    bit reported;
    fills_out = 0;
    reported = 1'b0;
    watching = 1'b0;
    writes_out = 0;
    quiet = 0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        fills_out = 0;
        writes_out = 0;
        quiet = 0;
        watching = 1'b0;
        continue;
      end

      // Check against the traffic seen before this edge's handshakes
      outstanding = fill_req_valid || (fills_out != 0) || wb_req_valid || wb_beat_valid ||
                    (writes_out != 0) || wb_rsp_valid;
      if (quiet == 0) reported = 1'b0;
      if (outstanding) begin
        busy_cycles++;
        if (!busy) begin
          busy_misses++;
          if (busy_misses <= 10) begin
            $error("busy low at cycle %0d with %0d fills and %0d write-backs out", cycle,
                   fills_out + int'(fill_req_valid), writes_out + int'(wb_req_valid));
          end
          errors++;
        end
        quiet = 0;
        watching = 1'b1;
      end else if (touch_valid || walk_active || (req_valid != '0) || inflight[0].valid ||
                   inflight[1].valid) begin
        quiet = 0;
      end else begin
        quiet++;
        if (busy && (quiet > BusyFallLimit) && !reported) begin
          reported = 1'b1;
          busy_stuck++;
          if (busy_stuck <= 10) begin
            $error("busy still high at cycle %0d, %0d cycles after the ports went quiet", cycle,
                   BusyFallLimit);
          end
          errors++;
        end
        if (watching && !busy) begin
          busy_falls++;
          watching = 1'b0;
        end
      end

      // Count the handshakes
      if (fill_req_valid && fill_req_ready) fills_out++;
      if (fill_word_valid && fill_word_ready) fills_out--;
      if (wb_req_valid && wb_req_ready) writes_out++;
      if (wb_rsp_valid) writes_out--;
    end
  end

  // Count cycles and catch hangs
  initial begin
    forever begin
      @(posedge clk_i);
      cycle <= cycle + 1;
      if (cycle > Watchdog) $fatal(1, "tb_bt_cache: watchdog expired at cycle %0d", cycle);
      for (int c = 0; c < NumClients; c++) begin
        if (rst_ni && inflight[c].valid && inflight[c].accepted &&
            (cycle > inflight[c].start + StallLimit)) begin
          $fatal(1, "tb_bt_cache: client %0d waited %0d cycles for seq %0d block %0d", c,
                 StallLimit, inflight[c].seq, inflight[c].block);
        end
      end
    end
  end

  // Probes
  task automatic present_probe(bit invalidate, int seq, int line);
    probe_valid <= 1'b1;
    probe <= '{invalidate: invalidate, seq: seq_t'(seq), line: BT_LINE_IDX_W'(line)};
  endtask

  task automatic finish_probe(output bit hit, output line_data_t data, output int latency,
                              output bit ok);
    ok = 1'b0;
    hit = 1'b0;
    data = '0;
    latency = 0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) continue;
      if (probe_valid && probe_ready) break;
    end
    probe_valid <= 1'b0;
    forever begin
      @(posedge clk_i);
      latency++;
      if (!rst_ni) return;
      if (probe_rsp_valid) break;
      if (latency > ProbeLimit) begin
        $error("probe of seq %0d line %0d not answered", probe.seq, probe.line);
        errors++;
        return;
      end
    end
    hit  = probe_rsp.hit;
    data = probe_rsp.data;
    ok   = 1'b1;
    probes_done++;
    if (hit) probe_hits++;
    if (latency > max_probe_latency) max_probe_latency = latency;
  endtask

  task automatic probe_line(bit invalidate, int seq, int line, output bit hit,
                            output line_data_t data, output int latency, output bit ok);
    if (!rst_ni) begin
      ok = 1'b0;
      hit = 1'b0;
      data = '0;
      latency = 0;
      return;
    end
    present_probe(invalidate, seq, line);
    finish_probe(hit, data, latency, ok);
    if (!rst_ni) begin
      probe_valid <= 1'b0;
      ok = 1'b0;
    end
  endtask

  task automatic idle(int n);
    repeat (n) begin
      @(posedge clk_i);
      if (!rst_ni) return;
    end
  endtask

  function automatic bit has_inflight(int seq, bit writes_only);
    for (int c = 0; c < NumClients; c++) begin
      if (inflight[c].valid && (inflight[c].seq == seq) && (!writes_only || inflight[c].write)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic wait_quiet(int seq, bit writes_only, output bit ok);
    ok = 1'b0;
    do begin
      @(posedge clk_i);
      if (!rst_ni) return;
    end while (has_inflight(
        seq, writes_only
    ));
    ok = 1'b1;
  endtask

  // Walk a table as the fork engine does: read memory, then merge each line from the cache
  task automatic walk(int seq, int lines, output bit ok);
    line_data_t snapshot[Lines];
    bit late[Lines];
    write_lock[seq] = 1'b1;
    wait_quiet(seq, 1'b1, ok);
    if (!ok) return;
    walk_seq <= seq_t'(seq);
    walk_active <= 1'b1;
    wb_query_seq <= seq_t'(seq);
    query_since = cycle + 1;
    idle(1);
    for (int l = 0; l < lines; l++) begin
      late[l] = ($urandom_range(1) == 1);
      if (!late[l]) snapshot[l] = memory_line(seq, l);
    end
    for (int l = 0; l < lines; l++) begin
      bit hit;
      line_data_t data;
      int latency;
      if (late[l]) begin
        idle($urandom_range(3));
        snapshot[l] = memory_line(seq, l);
      end
      probe_line(1'b0, seq, l, hit, data, latency, ok);
      if (!ok) begin
        walk_active <= 1'b0;
        return;
      end
      check_line("walk", seq, l, hit ? data : snapshot[l]);
      if ($urandom_range(3) == 0) idle($urandom_range(6));
    end
    walk_active <= 1'b0;
    write_lock.delete(seq);
    walks_done++;
    ok = 1'b1;
  endtask

  // Free a sequence: invalidate every line, wait for its write-backs, then check nothing is left
  task automatic free_seq(int seq, output bit ok);
    int waited;
    access_lock[seq] = 1'b1;
    wait_quiet(seq, 1'b0, ok);
    if (!ok) return;
    ok = 1'b0;
    wb_query_seq <= seq_t'(seq);
    query_since = cycle + 1;
    for (int l = 0; l < Lines; l++) begin
      bit hit;
      line_data_t data;
      int latency;
      bit probe_ok;
      probe_line(1'b1, seq, l, hit, data, latency, probe_ok);
      if (!probe_ok) return;
      if (hit) drops_seen++;
    end
    waited = 0;
    do begin
      @(posedge clk_i);
      if (!rst_ni) return;
      if (++waited > DrainLimit) begin
        $error("write-backs of seq %0d never drained", seq);
        errors++;
        return;
      end
    end while (wb_pending || (cycle <= query_since + 2));
    foreach (aw_open[k]) begin
      if (aw_open[k].seq == seq) begin
        $error("wb_pending low for seq %0d with a write-back open", seq);
        errors++;
      end
    end
    for (int l = 0; l < Lines; l++) begin
      bit hit;
      line_data_t data;
      int latency;
      bit probe_ok;
      probe_line(1'b0, seq, l, hit, data, latency, probe_ok);
      if (!probe_ok) return;
      if (hit) begin
        $error("seq %0d line %0d still held after it was freed", seq, l);
        errors++;
      end
    end
    forget_seq(seq);
    frees_done++;
    ok = 1'b1;
  endtask

  // Fresh lines of the filler sequences that fall in one set
  function automatic void next_filler(int set, output int seq, output int line);
    int n;
    n = filler_next.exists(set) ? filler_next[set] : 0;
    filler_next[set] = n + 1;
    seq = FillerSeqBase + (n % FillerSeqs);
    line = ((set ^ seq) & SetMask) | (((n / FillerSeqs) % 2) * BT_SETS);
  endfunction

  task automatic evict(int seq, int line, int c);
    for (int w = 0; w < BT_WAYS; w++) begin
      int filler_seq;
      int filler_line;
      bt_rsp_t answer;
      next_filler(set_of(seq, line), filler_seq, filler_line);
      access (c, 1'b0, 1'b0, filler_seq, filler_line * BT_LINE_ENTRIES, '0, answer);
    end
  endtask

  function automatic int count_of(bit responses_only, int key);
    if (responses_only) return b_seen.exists(key) ? b_seen[key] : 0;
    return aw_seen.exists(key) ? aw_seen[key] : 0;
  endfunction

  task automatic wait_count(bit responses_only, int key, int start_count, string what);
    int waited;
    waited = 0;
    while (count_of(
        responses_only, key
    ) == start_count) begin
      @(posedge clk_i);
      if (++waited > DirectedWait) begin
        $error("%s never seen", what);
        errors++;
        return;
      end
    end
  endtask

  task automatic drain_write_backs();
    int waited;
    u_mem.set_write_latency(10, 10);
    waited = 0;
    while (aw_open.size() != 0) begin
      idle(1);
      if (++waited > DirectedWait) begin
        $error("write-backs never drained");
        errors++;
        break;
      end
    end
    idle(20);
  endtask

  // Write a few entries of a line and return it as the model now has it
  task automatic dirty_line(int seq, int line);
    bt_rsp_t answer;
    for (int e = 0; e < BT_LINE_ENTRIES; e += 5) begin
      access (0, 1'b1, e == 0, seq, line * BT_LINE_ENTRIES + e, page_t'($urandom), answer);
    end
  endtask

  function automatic bit line_differs(int seq, int line, line_data_t data);
    for (int e = 0; e < BT_LINE_ENTRIES; e++) begin
      int key;
      key = entry_key(seq, line * BT_LINE_ENTRIES + e);
      if (model_page.exists(key) && (data[e*PAGE_W+:PAGE_W] !== model_page[key])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Directed case: a walk probes a line whose write-back is still open
  task automatic test_dr10();
    int seq;
    int line;
    int b_before;
    bit hit;
    line_data_t data;
    line_data_t snapshot;
    int latency;
    bit ok;
    seq  = 10;
    line = 5;
    $display("tb_bt_cache: DR-10, walk during an open write-back");
    adopt_seq(seq, 100, 1'b0);
    dirty_line(seq, line);
    u_mem.set_write_latency(600, 600);
    u_mem.set_backpressure(0, 0, 100);
    b_before = count_of(1'b1, line_key(seq, line));
    evict(seq, line, 1);
    wait_count(1'b0, line_key(seq, line), 0, "DR-10 write-back");
    snapshot = memory_line(seq, line);
    if (!line_differs(seq, line, snapshot)) begin
      $error("DR-10: memory already holds the new line, so the case proves nothing");
      errors++;
    end
    walk_seq <= seq_t'(seq);
    walk_active <= 1'b1;
    idle(1);
    probe_line(1'b0, seq, line, hit, data, latency, ok);
    if (!hit || (count_of(1'b1, line_key(seq, line)) != b_before) || (latency > 6)) begin
      $error("DR-10: probe hit %0d after %0d cycles, B seen %0d", hit, latency, count_of(
             1'b1, line_key(seq, line)) - b_before);
      errors++;
    end
    check_line("DR-10", seq, line, hit ? data : snapshot);
    for (int l = 0; l < 8; l++) begin
      probe_line(1'b0, seq, l, hit, data, latency, ok);
      check_line("DR-10 walk", seq, l, hit ? data : memory_line(seq, l));
    end
    walk_active <= 1'b0;
    for (int e = 0; e < BT_LINE_ENTRIES; e += 5) begin
      bt_rsp_t answer;
      access (1, 1'b0, 1'b0, seq, line * BT_LINE_ENTRIES + e, '0, answer);
    end
    if (count_of(1'b1, line_key(seq, line)) != b_before) begin
      $error("DR-10: the B came before the refill, so the buffer was not tested");
      errors++;
    end
    u_mem.set_backpressure(0, 0, 0);
    wait_count(1'b1, line_key(seq, line), b_before, "DR-10 B");
    drain_write_backs();
    $display("PASS tb_bt_cache: DR-10 probe answered in %0d cycles before the B", latency);
  endtask

  // Directed case: the B arrives during the walk, after memory gave the walker the old line
  task automatic test_walk_hold();
    int seq;
    int line;
    int other_seq;
    int other_line;
    bit hit;
    line_data_t data;
    line_data_t snapshot;
    int latency;
    bit ok;
    seq = 11;
    line = 9;
    other_seq = 10;
    other_line = 6;
    $display("tb_bt_cache: walk hold, B during the walk");
    adopt_seq(seq, 101, 1'b0);
    dirty_line(seq, line);
    dirty_line(other_seq, other_line);
    u_mem.set_write_latency(4, 8);
    u_mem.set_backpressure(0, 0, 100);
    walk_seq <= seq_t'(seq);
    walk_active <= 1'b1;
    idle(1);
    snapshot = memory_line(seq, line);
    evict(seq, line, 1);
    evict(other_seq, other_line, 1);
    wait_count(1'b0, line_key(seq, line), 0, "walk-hold write-back");
    u_mem.set_backpressure(0, 0, 0);
    wait_count(1'b1, line_key(seq, line), 0, "walk-hold B");
    wait_count(1'b1, line_key(other_seq, other_line), 0, "walk-hold B of another sequence");
    idle(20);
    probe_line(1'b0, other_seq, other_line, hit, data, latency, ok);
    if (hit) begin
      $error("walk hold: a line of another sequence was held after its B");
      errors++;
    end
    if (!line_differs(seq, line, snapshot)) begin
      $error("walk hold: the walker's copy is already new, so the case proves nothing");
      errors++;
    end
    probe_line(1'b0, seq, line, hit, data, latency, ok);
    if (!hit) begin
      $error("walk hold: line dropped from the buffer during the walk of its sequence");
      errors++;
    end
    check_line("walk hold", seq, line, hit ? data : snapshot);
    walk_active <= 1'b0;
    idle(4);
    probe_line(1'b0, seq, line, hit, data, latency, ok);
    if (hit) begin
      $error("walk hold: line still held after the walk ended");
      errors++;
    end
    check_line("walk hold, memory", seq, line, memory_line(seq, line));
    $display("PASS tb_bt_cache: walk hold");
  endtask

  // Directed case: wb_pending covers the buffer and the open write, and FREE waits for it
  task automatic test_slot_reuse();
    int seq;
    int line;
    int kept;
    int slot;
    int waited;
    bit hit;
    bit ok;
    line_data_t data;
    int latency;
    bt_rsp_t answer;
    page_t value;
    seq  = 12;
    line = 20;
    kept = 33;
    slot = 102;
    $display("tb_bt_cache: slot reuse, wb_pending until the B");
    adopt_seq(seq, slot, 1'b0);
    wb_query_seq <= seq_t'(seq);
    query_since = cycle + 1;
    dirty_line(seq, line);
    dirty_line(seq, kept);
    idle(3);
    if (wb_pending) begin
      $error("slot reuse: wb_pending high with nothing evicted");
      errors++;
    end
    u_mem.set_write_latency(150, 150);
    u_mem.set_backpressure(0, 100, 0);
    evict(seq, line, 1);
    idle(2);
    for (int i = 0; i < 100; i++) begin
      if (!wb_pending) begin
        $error("slot reuse: wb_pending low with a line in the buffer");
        errors++;
        break;
      end
      idle(1);
    end
    for (int l = 0; l < Lines; l++) begin
      probe_line(1'b1, seq, l, hit, data, latency, ok);
      if (hit != (l == kept)) begin
        $error("slot reuse: invalidation of line %0d reported hit %0d", l, hit);
        errors++;
      end
    end
    u_mem.set_backpressure(0, 0, 0);
    waited = 0;
    while (count_of(
        1'b1, line_key(seq, line)
    ) == 0) begin
      if (!wb_pending) begin
        $error("slot reuse: wb_pending low before the B");
        errors++;
        break;
      end
      idle(1);
      if (++waited > DirectedWait) break;
    end
    idle(3);
    if (wb_pending) begin
      $error("slot reuse: wb_pending high after the B");
      errors++;
    end
    if (count_of(1'b0, line_key(seq, kept)) != 0) begin
      $error("slot reuse: the invalidated dirty line was written back");
      errors++;
    end
    for (int l = 0; l < Lines; l++) begin
      probe_line(1'b0, seq, l, hit, data, latency, ok);
      if (hit) begin
        $error("slot reuse: line %0d left after the sequence was freed", l);
        errors++;
      end
    end
    forget_seq(seq);
    idle(SlotGuard);
    adopt_seq(seq, slot, 1'b0);
    value = page_t'($urandom);
    access (0, 1'b1, 1'b1, seq, line * BT_LINE_ENTRIES + 3, value, answer);
    access (1, 1'b0, 1'b0, seq, line * BT_LINE_ENTRIES + 3, '0, answer);
    evict(seq, line, 1);
    access (0, 1'b0, 1'b0, seq, line * BT_LINE_ENTRIES + 3, '0, answer);
    drain_write_backs();
    $display("PASS tb_bt_cache: slot reuse");
  endtask

  // Directed case: a tenant's second dirty eviction waits for its first, hits go on
  task automatic test_own_entry();
    int set;
    int seqs[$];
    int lines[$];
    int tag;
    int hits_before;
    int fseq;
    int fline;
    int other_seq;
    int other_line;
    bit hit;
    bit ok;
    line_data_t data;
    int latency;
    bt_rsp_t answer;
    set = 41;
    other_seq = FillerSeqBase;
    other_line = 3;
    $display("tb_bt_cache: own entry, the second eviction of one tenant waits");
    access (1, 1'b1, 1'b1, other_seq, other_line * BT_LINE_ENTRIES, page_t'($urandom), answer);
    u_mem.set_backpressure(0, 100, 0);
    for (int k = 0; k < BT_WAYS + 1; k++) begin
      next_filler(set, fseq, fline);
      seqs.push_back(fseq);
      lines.push_back(fline);
      access (0, 1'b1, 1'b1, fseq, fline * BT_LINE_ENTRIES + 1, page_t'($urandom), answer);
    end
    idle(4);
    if (!u_dut.buffer_busy[0] || ($countones(u_dut.buffer_busy) != 1)) begin
      $error("own entry: buffer entries %b after one dirty eviction of tenant 0",
             u_dut.buffer_busy);
      errors++;
    end
    next_filler(set, fseq, fline);
    seqs.push_back(fseq);
    lines.push_back(fline);
    tag = queue_access(0, 1'b1, 1'b1, fseq, fline * BT_LINE_ENTRIES + 1, page_t'($urandom));
    hits_before = responses;
    for (int i = 0; i < 20; i++) begin
      access (1, 1'b0, 1'b0, other_seq, other_line * BT_LINE_ENTRIES, '0, answer);
    end
    probe_line(1'b0, other_seq, other_line, hit, data, latency, ok);
    check_line("own entry probe", other_seq, other_line, data);
    idle(200);
    if (completed_tag[0] == tag) begin
      $error("own entry: a second dirty eviction of tenant 0 went ahead before the first B");
      errors++;
    end
    if (responses - hits_before != 20) begin
      $error("own entry: hits of the other client stalled behind the waiting miss");
      errors++;
    end
    u_mem.set_backpressure(0, 0, 0);
    wait (completed_tag[0] == tag);
    foreach (seqs[k]) begin
      access (1, 1'b0, 1'b0, seqs[k], lines[k] * BT_LINE_ENTRIES + 1, '0, answer);
    end
    drain_write_backs();
    $display("PASS tb_bt_cache: own entry");
  endtask

  // Directed case: a write whose victim's tenant has its entry in use goes around the cache
  task automatic test_write_around();
    int set;
    int seq;
    int line;
    int fseq;
    int fline;
    int arounds_before;
    int tag;
    page_t value;
    bit hit;
    bit ok;
    line_data_t data;
    int latency;
    bt_rsp_t answer;
    set = 42;
    seq = 18;
    $display("tb_bt_cache: write around the cache past another tenant's entry");
    adopt_seq(seq, 108, 1'b0);
    u_mem.set_backpressure(0, 100, 0);
    for (int k = 0; k < BT_WAYS + 1; k++) begin
      next_filler(set, fseq, fline);
      access (0, 1'b1, 1'b1, fseq, fline * BT_LINE_ENTRIES + 2, page_t'($urandom), answer);
    end
    idle(4);
    if (!u_dut.buffer_busy[0]) begin
      $error("write around: tenant 0 has no write-back open");
      errors++;
    end

    // Write a line of another tenant in the same set: answered at once, not installed
    line = (set ^ seq) & SetMask;
    value = page_t'($urandom);
    arounds_before = arounds;
    tag = queue_access(1, 1'b1, 1'b1, seq, line * BT_LINE_ENTRIES + 9, value);
    for (int i = 0; (i < DirectedWait) && (completed_tag[1] != tag); i++) idle(1);
    if (completed_tag[1] != tag) begin
      $error("write around: the write waited for another tenant's write-back");
      errors++;
      u_mem.set_backpressure(0, 0, 0);
      wait (completed_tag[1] == tag);
    end else if (last_rsp[1].err || (arounds == arounds_before)) begin
      $error("write around: err %0d, %0d writes around the cache", last_rsp[1].err,
             arounds - arounds_before);
      errors++;
    end
    probe_line(1'b0, seq, line, hit, data, latency, ok);
    if (!hit) begin
      $error("write around: the written line is neither cached nor buffered");
      errors++;
    end
    check_line("write around, probe", seq, line, data);
    access (0, 1'b0, 1'b0, seq, line * BT_LINE_ENTRIES + 9, '0, answer);
    if (answer.err || (answer.page !== value)) begin
      $error("write around: read back %h, err %0d, wrote %h", answer.page, answer.err, value);
      errors++;
    end
    u_mem.set_backpressure(0, 0, 0);
    drain_write_backs();
    check_line("write around, memory", seq, line, memory_line(seq, line));
    $display("PASS tb_bt_cache: write around the cache");
  endtask

  // Directed case: failed write-back sets the fault, failed fill answers with an error
  task automatic test_errors();
    int seq;
    int slot;
    int line;
    int bad_seq;
    int bad_slot;
    int seen;
    bt_rsp_t answer;
    seq = 13;
    slot = 103;
    line = 40;
    bad_seq = 14;
    bad_slot = 104;
    $display("tb_bt_cache: write-back and fill errors");
    adopt_seq(seq, slot, 1'b0);
    adopt_seq(bad_seq, bad_slot, 1'b0);
    u_mem.add_error_range(line_addr(slot, 0), line_addr(slot, Lines) - 1, AXI_RESP_SLVERR, 1'b0,
                          1'b1);
    u_mem.add_error_range(line_addr(bad_slot, 0), line_addr(bad_slot, Lines) - 1, AXI_RESP_DECERR,
                          1'b1, 1'b0);
    seen = faults_seen;
    dirty_line(seq, line);
    evict(seq, line, 1);
    wait_count(1'b1, line_key(seq, line), 0, "failed write-back");
    idle(4);
    if ((faults_seen != seen + 1) || !faulted.exists(seq)) begin
      $error("errors: no fault for the failed write-back of seq %0d", seq);
      errors++;
    end

    // Keep the failed line: probes and fills see it, and it is pending until the FREE
    begin
      bit hit;
      bit ok;
      line_data_t data;
      int latency;
      probe_line(1'b0, seq, line, hit, data, latency, ok);
      if (!hit) begin
        $error("errors: the line of a failed write-back is gone");
        errors++;
      end
      check_line("errors, failed line", seq, line, data);
      if (!line_differs(seq, line, memory_line(seq, line))) begin
        $error("errors: memory holds the new line, so the case proves nothing");
        errors++;
      end
      access (0, 1'b0, 1'b0, seq, line * BT_LINE_ENTRIES + 5, '0, answer);
      if (answer.err || (answer.page != model_page[entry_key(seq, line*BT_LINE_ENTRIES+5)])) begin
        $error("errors: a fill after a failed write-back gave %h", answer.page);
        errors++;
      end
      evict(seq, line, 1);
      wb_query_seq <= seq_t'(seq);
      idle(200);
      if (!wb_pending) begin
        $error("errors: wb_pending low with a failed line of seq %0d kept", seq);
        errors++;
      end
      probe_line(1'b0, seq, line, hit, data, latency, ok);
      if (!hit) begin
        $error("errors: the failed line is gone after a clean eviction");
        errors++;
      end
      check_line("errors, failed line after eviction", seq, line, data);
      free_seq(seq, ok);
      if (!ok) begin
        $error("errors: FREE of a sequence with a failed line did not finish");
        errors++;
      end
    end
    access (0, 1'b0, 1'b0, bad_seq, 7 * BT_LINE_ENTRIES, '0, answer);
    if (!answer.err) begin
      $error("errors: a failed fill answered without error");
      errors++;
    end
    access (0, 1'b1, 1'b0, bad_seq, 7 * BT_LINE_ENTRIES + 2, page_t'($urandom), answer);
    if (!answer.err) begin
      $error("errors: a write behind a failed fill answered without error");
      errors++;
    end
    access (1, 1'b1, 1'b1, bad_seq, 9 * BT_LINE_ENTRIES + 2, page_t'(16'h1234), answer);
    access (1, 1'b0, 1'b0, bad_seq, 9 * BT_LINE_ENTRIES + 2, '0, answer);
    if (answer.err || (answer.page != 16'h1234)) begin
      $error("errors: a line allocated without a fill did not answer");
      errors++;
    end
    u_mem.clear_errors();
    $display("PASS tb_bt_cache: write-back and fill errors");
  endtask

  // Directed case: failed lines of eight tenants, each in its own entry, fail no other tenant
  task automatic test_failed_lines();
    int set;
    int seq;
    int line;
    int victim_seqs[$];
    int victim_lines[$];
    bit ok;
    bit hit;
    line_data_t data;
    int latency;
    bt_rsp_t answer;
    line_data_t expected;
    int failed_line[int];
    set = 40;
    $display("tb_bt_cache: failed lines of %0d tenants", FailedTenants);
    for (int k = 0; k < FailedTenants; k++) begin
      adopt_seq(FailedSeqBase + k, FailedSlotBase + k, 1'b0);
    end
    adopt_seq(HealthySeq, FailedSlotBase + FailedTenants, 1'b0);
    adopt_seq(SecondFailedSeq, FailedSlotBase + FailedTenants + 1, 1'b0);

    // Fill one set with dirty lines of four of the tenants while their writes still succeed
    for (int k = 0; k < BT_WAYS; k++) begin
      seq  = FailedSeqBase + k;
      line = (set ^ seq) & SetMask;
      access (0, 1'b1, 1'b1, seq, line * BT_LINE_ENTRIES, page_t'($urandom), answer);
      victim_seqs.push_back(seq);
      victim_lines.push_back(line);
    end

    // Fail one write-back of every one of the eight tables
    for (int k = 0; k < FailedTenants; k++) begin
      seq = FailedSeqBase + k;
      u_mem.add_error_range(line_addr(slot_of[seq], 0), line_addr(slot_of[seq], Lines) - 1,
                            AXI_RESP_SLVERR, 1'b0, 1'b1);
      line = 70 + k;
      if (set_of(seq, line) == set) line++;
      failed_line[seq] = line;
      dirty_line(seq, line);
      evict(seq, line, 1);
    end
    idle(200);
    for (int k = 0; k < FailedTenants; k++) begin
      if (!faulted.exists(FailedSeqBase + k)) begin
        $error("failed lines: no fault for seq %0d", FailedSeqBase + k);
        errors++;
      end
    end

    // Another tenant writes a line whose victim cannot leave: it goes around, not refused
    line = (set ^ HealthySeq) & SetMask;
    access (0, 1'b1, 1'b1, HealthySeq, line * BT_LINE_ENTRIES + 3, page_t'($urandom), answer);
    if (answer.err) begin
      $error("failed lines: a write of a tenant with no failed line was refused");
      errors++;
    end
    line = ((set ^ HealthySeq) & SetMask) | BT_SETS;
    expected = memory_line(HealthySeq, line);
    access (1, 1'b0, 1'b0, HealthySeq, line * BT_LINE_ENTRIES + 6, '0, answer);
    if (answer.err || (answer.page !== expected[6*PAGE_W+:PAGE_W])) begin
      $error("failed lines: a read past the stuck victims gave %h, err %0d", answer.page,
             answer.err);
      errors++;
    end

    // A tenant over its allowance has its own evicting write refused
    line = (set ^ SecondFailedSeq) & SetMask;
    access (0, 1'b1, 1'b1, SecondFailedSeq, line * BT_LINE_ENTRIES + 3, page_t'($urandom), answer);
    if (!answer.err) begin
      $error("failed lines: an evicting write of a tenant with a failed line was not refused");
      errors++;
    end

    // The failed lines still serve probes and fills, and the stuck dirty lines are intact
    for (int k = 0; k < FailedTenants; k++) begin
      seq = FailedSeqBase + k;
      probe_line(1'b0, seq, failed_line[seq], hit, data, latency, ok);
      if (!hit) begin
        $error("failed lines: the failed line of seq %0d is gone", seq);
        errors++;
      end
      check_line("failed lines, probe", seq, failed_line[seq], data);
    end
    seq = FailedSeqBase + FailedTenants - 1;
    access (1, 1'b0, 1'b0, seq, failed_line[seq] * BT_LINE_ENTRIES + 5, '0, answer);
    if (answer.err || (answer.page !== model_page[entry_key(
            seq, failed_line[seq]*BT_LINE_ENTRIES+5
        )])) begin
      $error("failed lines: a fill of a failed line gave %h, err %0d", answer.page, answer.err);
      errors++;
    end
    foreach (victim_seqs[k]) begin
      access (1, 1'b0, 1'b0, victim_seqs[k], victim_lines[k] * BT_LINE_ENTRIES, '0, answer);
      if (answer.page !== model_page[entry_key(
              victim_seqs[k], victim_lines[k]*BT_LINE_ENTRIES
          )]) begin
        $error("failed lines: dirty line of seq %0d gave %h", victim_seqs[k], answer.page);
        errors++;
      end
    end

    // Walk and free the faulted table of that tenant, then its write goes ahead
    walk(FailedSeqBase, Lines, ok);
    free_seq(FailedSeqBase, ok);
    if (!ok) begin
      $error("failed lines: FREE of a faulted table did not finish");
      errors++;
    end
    line = (set ^ SecondFailedSeq) & SetMask;
    access (0, 1'b1, 1'b1, SecondFailedSeq, line * BT_LINE_ENTRIES + 3, page_t'($urandom), answer);
    if (answer.err) begin
      $error("failed lines: a write after the FREE of its tenant's faulted table was refused");
      errors++;
    end

    // Free the other faulted tables
    for (int k = 1; k < FailedTenants; k++) begin
      walk(FailedSeqBase + k, Lines, ok);
      free_seq(FailedSeqBase + k, ok);
      if (!ok) begin
        $error("failed lines: FREE of seq %0d did not finish", FailedSeqBase + k);
        errors++;
      end
    end
    u_mem.clear_errors();
    drain_write_backs();
    $display("PASS tb_bt_cache: failed lines of %0d tenants", FailedTenants);
  endtask

  // Directed case: a line written again while its first write-back waits stays until that B
  task automatic test_second_copy();
    int seq;
    int line;
    bt_rsp_t answer;
    seq  = 16;
    line = 60;
    $display("tb_bt_cache: second copy of a line behind an open write-back");
    adopt_seq(seq, 106, 1'b0);
    dirty_line(seq, line);
    u_mem.set_write_latency(400, 400);
    evict(seq, line, 1);
    wait_count(1'b0, line_key(seq, line), 0, "first write-back");
    access (1, 1'b0, 1'b0, seq, line * BT_LINE_ENTRIES + 5, '0, answer);
    access (0, 1'b1, 1'b0, seq, line * BT_LINE_ENTRIES + 3, page_t'($urandom), answer);
    evict(seq, line, 1);
    idle(50);
    if ((count_of(
            1'b0, line_key(seq, line)
        ) != 1) || (count_of(
            1'b1, line_key(seq, line)
        ) != 0)) begin
      $error("second copy: written before the B of the first");
      errors++;
    end
    wait_count(1'b1, line_key(seq, line), 0, "first B");
    evict(seq, line, 1);
    wait_count(1'b1, line_key(seq, line), 1, "second B");
    check_line("second copy, memory", seq, line, memory_line(seq, line));
    drain_write_backs();
    $display("PASS tb_bt_cache: second copy");
  endtask

  // Directed case: an invalidation of a line whose fill is still out keeps it out of the cache
  task automatic test_invalidate_fill();
    int seq;
    int line;
    int tag;
    bit hit;
    bit ok;
    line_data_t data;
    int latency;
    bt_rsp_t answer;
    seq  = 15;
    line = 50;
    $display("tb_bt_cache: invalidation during a fill");
    adopt_seq(seq, 105, 1'b0);
    u_mem.set_read_latency(200, 200);
    tag = queue_access(0, 1'b0, 1'b0, seq, line * BT_LINE_ENTRIES + 4, '0);
    idle(20);
    probe_line(1'b1, seq, line, hit, data, latency, ok);
    if (hit || (completed_tag[0] == tag)) begin
      $error("invalidate during fill: hit %0d, read done %0d", hit, completed_tag[0] == tag);
      errors++;
    end
    wait (completed_tag[0] == tag);
    u_mem.set_read_latency(20, 20);
    probe_line(1'b0, seq, line, hit, data, latency, ok);
    if (hit) begin
      $error("invalidate during fill: the line was installed after its invalidation");
      errors++;
    end
    access (0, 1'b1, 1'b1, seq, line * BT_LINE_ENTRIES + 4, page_t'($urandom), answer);
    access (1, 1'b0, 1'b0, seq, line * BT_LINE_ENTRIES + 4, '0, answer);
    $display("PASS tb_bt_cache: invalidation during a fill");
  endtask

  // Touches: present one for a cycle, as the front end does at decode
  task automatic send_touch(int seq, int line);
    touch_valid <= 1'b1;
    touch <= '{seq: seq_t'(seq), slot: slot_t'(slot_of[seq]), line: BT_LINE_IDX_W'(line)};
    touches_sent++;
    @(posedge clk_i);
    touch_valid <= 1'b0;
  endtask

  task automatic expect_present(string what, int seq, int line, bit present);
    bit hit;
    bit ok;
    line_data_t data;
    int latency;
    probe_line(1'b0, seq, line, hit, data, latency, ok);
    if (!ok || (hit != present)) begin
      $error("%s: line %0d of seq %0d %s", what, line, seq, present ? "missing" : "present");
      errors++;
    end else if (hit) begin
      check_line(what, seq, line, data);
    end
  endtask

  task automatic expect_fills(string what, int unsigned start, int unsigned count);
    if (fill_reqs - start != count) begin
      $error("%s: %0d fills, expected %0d", what, fill_reqs - start, count);
      errors++;
    end
  endtask

  task automatic test_touch();
    int seq;
    int start;
    int tag;
    bit ok;
    bit hit;
    line_data_t data;
    int latency;
    seq = 17;
    $display("tb_bt_cache: touches");
    adopt_seq(seq, 107, 1'b0);
    u_mem.set_read_latency(20, 20);

    // Write lines 3 and 12 and push them out to memory
    dirty_line(seq, 3);
    dirty_line(seq, 12);
    evict(seq, 3, 1);
    evict(seq, 12, 1);
    drain_write_backs();
    expect_present("touch setup", seq, 3, 1'b0);

    // Fill a missing line, then leave a present one alone
    start = fill_reqs;
    send_touch(seq, 3);
    idle(60);
    expect_fills("touch of a missing line", start, 1);
    if (last_fill_addr != line_addr(slot_of[seq], 3)) begin
      $error("touch filled 0x%0h, expected line 3 at 0x%0h", last_fill_addr, line_addr(
             slot_of[seq], 3));
      errors++;
    end
    expect_present("touch of a missing line", seq, 3, 1'b1);
    start = fill_reqs;
    send_touch(seq, 3);
    idle(60);
    expect_fills("touch of a present line", start, 0);
    expect_present("touch of a present line", seq, 3, 1'b1);

    // Touch a line whose client fill is in flight: one fill only
    u_mem.set_read_latency(200, 200);
    expect_present("race setup", seq, 3, 1'b1);
    probe_line(1'b1, seq, 3, hit, data, latency, ok);
    start = fill_reqs;
    tag = queue_access(0, 1'b0, 1'b0, seq, 3 * BT_LINE_ENTRIES + 5, '0);
    idle(20);
    send_touch(seq, 3);
    wait (completed_tag[0] == tag);
    idle(60);
    expect_fills("touch behind a fill of its line", start, 1);
    expect_present("touch behind a fill of its line", seq, 3, 1'b1);

    // Touch another line while a client fill runs: the touch waits for the miss register
    start = fill_reqs;
    tag = queue_access(0, 1'b0, 1'b0, seq, 20 * BT_LINE_ENTRIES, '0);
    idle(20);
    send_touch(seq, 12);
    wait (completed_tag[0] == tag);
    idle(260);
    expect_fills("touch behind another line's fill", start, 2);
    expect_present("touch behind another line's fill", seq, 12, 1'b1);

    // A second touch while one is held is dropped
    start = fill_reqs;
    tag = queue_access(0, 1'b0, 1'b0, seq, 21 * BT_LINE_ENTRIES, '0);
    idle(20);
    send_touch(seq, 22);
    send_touch(seq, 23);
    wait (completed_tag[0] == tag);
    idle(260);
    expect_fills("two touches at once", start, 2);
    expect_present("two touches at once", seq, 22, 1'b1);
    expect_present("two touches at once", seq, 23, 1'b0);

    // An invalidation during a touch's fill keeps the line out
    start = fill_reqs;
    send_touch(seq, 24);
    idle(20);
    probe_line(1'b1, seq, 24, hit, data, latency, ok);
    idle(260);
    expect_fills("invalidation during a touch's fill", start, 1);
    expect_present("invalidation during a touch's fill", seq, 24, 1'b0);

    // An invalidation of the sequence drops a held touch
    start = fill_reqs;
    tag = queue_access(0, 1'b0, 1'b0, seq, 25 * BT_LINE_ENTRIES, '0);
    idle(20);
    send_touch(seq, 26);
    probe_line(1'b1, seq, 40, hit, data, latency, ok);
    wait (completed_tag[0] == tag);
    idle(260);
    expect_fills("invalidation of a held touch", start, 1);
    expect_present("invalidation of a held touch", seq, 26, 1'b0);

    // Touch during a walk of the same table; the walk checks every line against the model
    u_mem.set_read_latency(20, 20);
    fork
      walk(seq, 32, ok);
      begin
        idle(10);
        send_touch(seq, 27);
        idle(30);
        send_touch(seq, 12);
      end
    join
    if (!ok) begin
      $error("walk beside touches did not finish");
      errors++;
    end
    expect_present("touch during a walk", seq, 27, 1'b1);
    $display("PASS tb_bt_cache: touches");
  endtask

  task automatic expect_touch_faults(string what, int unsigned start, int unsigned count);
    if (touch_faults - start != count) begin
      $error("%s: %0d touch faults, expected %0d", what, touch_faults - start, count);
      errors++;
    end
  endtask

  task automatic wait_fill_word(string what);
    int waited;
    waited = 0;
    do begin
      @(posedge clk_i);
      if (++waited > DirectedWait) begin
        $error("%s: no fill word", what);
        errors++;
        return;
      end
    end while (!(fill_word_valid && fill_word_ready));
  endtask

  // Directed case: a touch whose fill fails reports a fault and installs nothing
  task automatic test_touch_fault();
    int seq;
    int start;
    int faults;
    bit hit;
    bit ok;
    line_data_t data;
    line_data_t expected;
    int latency;
    bt_rsp_t answer;
    int unsigned errors_before;
    seq = 19;
    errors_before = errors;
    $display("tb_bt_cache: touches whose fill fails");
    adopt_seq(seq, 109, 1'b0);
    u_mem.set_read_latency(40, 40);

    // Fail every read of the table: the touch reports it, and a later read fails on its own fill
    u_mem.add_error_range(line_addr(slot_of[seq], 0), line_addr(slot_of[seq], Lines) - 1,
                          AXI_RESP_SLVERR, 1'b1, 1'b0);
    start  = fill_reqs;
    faults = touch_faults;
    send_touch(seq, 5);
    idle(80);
    expect_fills("failed touch", start, 1);
    expect_touch_faults("failed touch", faults, 1);
    expect_present("failed touch", seq, 5, 1'b0);
    access (0, 1'b0, 1'b0, seq, 5 * BT_LINE_ENTRIES + 2, '0, answer);
    if (!answer.err) begin
      $error("failed touch: a read of the line answered without error");
      errors++;
    end
    expect_fills("read after a failed touch", start, 2);
    expect_touch_faults("read after a failed touch", faults, 1);
    u_mem.clear_errors();

    // Fail only the touch's read while a read of its line waits behind it: the read fills again
    expected = memory_line(seq, 6);
    start = fill_reqs;
    faults = touch_faults;
    u_mem.add_read_error(u_mem.ar_number, -1, AXI_RESP_SLVERR);
    send_touch(seq, 6);
    idle(2);
    access (1, 1'b0, 1'b0, seq, 6 * BT_LINE_ENTRIES + 4, '0, answer);
    if (answer.err || (answer.page !== expected[4*PAGE_W+:PAGE_W])) begin
      $error("one failed touch read: the read behind it gave %h, err %0d, memory holds %h",
             answer.page, answer.err, expected[4*PAGE_W+:PAGE_W]);
      errors++;
    end
    idle(10);
    expect_fills("one failed touch read", start, 2);
    expect_touch_faults("one failed touch read", faults, 1);
    expect_present("one failed touch read", seq, 6, 1'b1);

    // Fail both reads: the touch reports, the read behind it answers with the error
    start = fill_reqs;
    faults = touch_faults;
    u_mem.add_read_error(u_mem.ar_number, -1, AXI_RESP_SLVERR);
    u_mem.add_read_error(u_mem.ar_number + 1, -1, AXI_RESP_DECERR);
    send_touch(seq, 7);
    idle(2);
    access (1, 1'b0, 1'b0, seq, 7 * BT_LINE_ENTRIES + 4, '0, answer);
    if (!answer.err) begin
      $error("two failed reads: the read behind the touch answered without error");
      errors++;
    end
    idle(10);
    expect_fills("two failed reads", start, 2);
    expect_touch_faults("two failed reads", faults, 1);
    expect_present("two failed reads", seq, 7, 1'b0);

    // Invalidate the line while the touch's failed fill is out: the fault is still reported
    start = fill_reqs;
    faults = touch_faults;
    u_mem.add_read_error(u_mem.ar_number, -1, AXI_RESP_SLVERR);
    send_touch(seq, 8);
    idle(10);
    probe_line(1'b1, seq, 8, hit, data, latency, ok);
    idle(80);
    expect_fills("invalidation during a failed touch", start, 1);
    expect_touch_faults("invalidation during a failed touch", faults, 1);
    expect_present("invalidation during a failed touch", seq, 8, 1'b0);
    u_mem.clear_errors();
    $display("%s tb_bt_cache: touches whose fill fails", (errors == errors_before) ? "PASS" : "FAIL");
  endtask

  // Directed case: the answer of a failed install keeps its error while the next miss starts
  // before the answer is taken, from a fresh request or a held touch, at every offset
  task automatic test_failed_answer();
    int seq;
    int start;
    int faults;
    int tag;
    int behind_tag;
    int line;
    int waited;
    bt_rsp_t answer;
    line_data_t expected;
    int unsigned errors_before;
    seq = 19;
    errors_before = errors;
    $display("tb_bt_cache: failed installs with the next miss close behind");
    u_mem.set_read_latency(30, 30);
    line = 10;
    for (int offset = 0; offset < 8; offset++) begin
      for (int by_touch = 0; by_touch < 2; by_touch++) begin
        start = fill_reqs;
        faults = touch_faults;
        hold_rsp[0] = 1'b1;
        u_mem.add_read_error(u_mem.ar_number, -1, AXI_RESP_SLVERR);
        tag = queue_access(0, 1'b0, 1'b0, seq, line * BT_LINE_ENTRIES + 1, '0);
        if (by_touch != 0) begin
          idle(4);
          send_touch(seq, line + 1);
        end
        wait_fill_word("failed install");
        if (by_touch == 0) begin
          idle(offset);
          expected = memory_line(seq, line + 1);
          behind_tag = queue_access(1, 1'b0, 1'b0, seq, (line + 1) * BT_LINE_ENTRIES + 3, '0);
        end

        // Take the failed answer only after the next miss has sent its read
        waited = 0;
        while ((fill_reqs - start < 2) && (waited < DirectedWait)) begin
          idle(1);
          waited++;
        end
        if ((fill_reqs - start < 2) || (completed_tag[0] == tag)) begin
          $error("failed answer, offset %0d, touch %0d: %0d fills, answer taken %0d", offset,
                 by_touch, fill_reqs - start, completed_tag[0] == tag);
          errors++;
        end
        idle(offset);
        hold_rsp[0] = 1'b0;
        wait (completed_tag[0] == tag);
        if (!last_rsp[0].err) begin
          $error("failed answer, offset %0d, touch %0d: the read of a failed fill answered without error",
                 offset, by_touch);
          errors++;
        end
        if (by_touch == 0) begin
          wait (completed_tag[1] == behind_tag);
          if (last_rsp[1].err || (last_rsp[1].page !== expected[3*PAGE_W+:PAGE_W])) begin
            $error("failed answer, offset %0d: the next miss gave %h, err %0d, memory holds %h",
                   offset, last_rsp[1].page, last_rsp[1].err, expected[3*PAGE_W+:PAGE_W]);
            errors++;
          end
        end else begin
          idle(60);
          expect_present("failed answer with a touch behind it", seq, line + 1, 1'b1);
        end
        expect_fills("failed answer", start, 2);
        expect_touch_faults("failed answer", faults, 0);
        line += 2;
      end
    end
    $display("%s tb_bt_cache: failed installs with the next miss close behind",
             (errors == errors_before) ? "PASS" : "FAIL");
  endtask

  // Reset, with a request and a probe waiting at the ports for the first cycle after it
  task automatic reset_with_access(int low_cycles);
    bit hit;
    bit ok;
    line_data_t data;
    int latency;
    int seq;
    int tag;
    #2 rst_ni = 1'b0;
    walk_active <= 1'b0;
    probe_valid <= 1'b0;
    rebuild_after_reset();
    resets_done++;
    seq = live_list[0];
    tag = queue_access(0, 1'b1, 1'b1, seq, 17, page_t'($urandom));
    present_probe(1'b0, seq, 2);
    idle_in_reset(low_cycles);
    #2 rst_ni = 1'b1;
    $display("tb_bt_cache: reset released at cycle %0d", cycle);
    finish_probe(hit, data, latency, ok);
    if (!ok || hit) begin
      $error("reset: probe in the first cycle answered ok %0d hit %0d", ok, hit);
      errors++;
    end
    wait (completed_tag[0] == tag);
  endtask

  task automatic idle_in_reset(int n);
    repeat (n) @(posedge clk_i);
  endtask

  // Settings of the memory for a stretch of random traffic
  task automatic vary_memory();
    int kind;
    kind = $urandom_range(9);
    u_mem.set_read_latency(1, $urandom_range(80, 2));
    if (kind == 0) begin
      u_mem.set_write_latency(300, 700);
    end else begin
      u_mem.set_write_latency(1, $urandom_range(200, 2));
    end
    u_mem.set_backpressure($urandom_range(30), (kind == 1) ? 100 : $urandom_range(50),
                           $urandom_range(50));
    u_mem.set_r_stall($urandom_range(20));
    client_rate = $urandom_range(70, 10);
    write_pct = $urandom_range(60, 10);
    rsp_ready_pct = $urandom_range(100, 50);
  endtask

  function automatic void plan_errors();
    for (int n = 0; n < 4000; n++) begin
      if ($urandom_range(999) < 12) begin
        u_mem.add_write_error(u_mem.aw_number + n, ($urandom_range(1
                              ) == 1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
      end
      if ($urandom_range(999) < 15) begin
        u_mem.add_read_error(u_mem.ar_number + n, -1, AXI_RESP_SLVERR);
      end
    end
  endfunction

  // Change the memory settings on a fixed schedule while random traffic runs; a full AW stall
  // lasts only part of a stretch, so that the buffer fills and then drains
  initial begin
    forever begin
      @(posedge clk_i);
      if (!random_on) continue;
      if ((cycle % SettingCycles) == 0) begin
        vary_memory();
      end else if ((cycle % SettingCycles) == StormCycles) begin
        u_mem.set_backpressure($urandom_range(30), $urandom_range(50), $urandom_range(50));
      end
    end
  end

  // Touch written lines of live tables now and then, as decodes of TREE commands do
  initial begin
    forever begin
      @(posedge clk_i);
      if (!random_on) continue;
      touch_valid <= 1'b0;
      if (!rst_ni || ($urandom_range(149) != 0) || (live_list.size() == 0)) continue;
      begin
        int seq;
        int line;
        seq  = live_list[$urandom_range(live_list.size()-1)];
        line = hot_base[seq];
        if (access_lock.exists(seq) || !line_written.exists(line_key(seq, line))) continue;
        touch_valid <= 1'b1;
        touch <= '{seq: seq_t'(seq), slot: slot_t'(slot_of[seq]), line: BT_LINE_IDX_W'(line)};
        touches_sent++;
      end
    end
  end

  // Random clients against random walks and frees
  task automatic random_phase(longint unsigned end_cycle, longint unsigned reset_at);
    bit reset_pending;
    reset_pending = (reset_at != 0);
    random_on = 1'b1;
    while (cycle < end_cycle) begin
      int choice;
      int seq;
      bit ok;
      if (reset_pending && (cycle >= reset_at)) begin
        reset_pending = 1'b0;
        $display("tb_bt_cache: reset in mid-traffic at cycle %0d", cycle);
        reset_with_access(4);
        plan_errors();
        continue;
      end
      if ($urandom_range(19) == 0) begin
        seq = live_list[$urandom_range(live_list.size()-1)];
        hot_base[seq] = $urandom_range(Lines - 1);
      end
      seq = -1;
      foreach (live_list[i]) if (faulted.exists(live_list[i])) seq = live_list[i];
      choice = $urandom_range(99);
      if (seq >= 0 || choice < 12) begin
        int slot;
        if (seq < 0) seq = live_list[$urandom_range(live_list.size()-1)];
        slot = slot_of[seq];

        // Walk a faulted table first, as FREE does
        if (faulted.exists(seq)) begin
          walk(seq, Lines, ok);
          if (!ok) continue;
          faulted_walks++;
        end
        free_seq(seq, ok);
        if (ok) create_random_seq(($urandom_range(1) == 1) ? slot : -1);
      end else if (choice < 60) begin
        seq = live_list[$urandom_range(live_list.size()-1)];
        walk(seq, ($urandom_range(1) == 1) ? Lines : 24, ok);
      end else begin
        idle($urandom_range(150, 10));
      end
      if (reset_pending && (cycle >= reset_at)) continue;
    end
    random_on = 1'b0;
  endtask

  // Let every request finish, then compare every line of every table
  task automatic final_sweep();
    int waited;
    bit ok;
    random_on = 1'b0;
    touch_valid <= 1'b0;
    u_mem.set_backpressure(0, 0, 0);
    u_mem.set_write_latency(1, 20);
    waited = 0;
    while (inflight[0].valid || inflight[1].valid) begin
      idle(1);
      if (++waited > DrainLimit) break;
    end
    foreach (live_list[i]) walk(live_list[i], Lines, ok);
  endtask

  task automatic judge();
    $display(
        "tb_bt_cache: %0d responses (%0d cycles at least), %0d reads checked, %0d writes, %0d error responses",
        responses, min_rsp_latency, checked_reads, writes_done, err_responses);
    $display(
        "tb_bt_cache: %0d probes (%0d hit, %0d cycles at most), %0d walks, %0d frees, %0d drops",
        probes_done, probe_hits, max_probe_latency, walks_done, frees_done, drops_seen);
    $display("tb_bt_cache: %0d write-backs, %0d faults, %0d held by a walk, %0d lines checked",
             write_backs, faults_seen, held_events, lines_checked);
    $display(
        "tb_bt_cache: %0d blocked installs, %0d reads past a stuck victim, %0d parked, %0d answered under a miss",
        blocked_installs, stuck_reads, parks, under_miss);
    $display("tb_bt_cache: %0d writes around the cache, %0d writes refused for their own tenant",
             arounds, refusals);
    $display("tb_bt_cache: %0d walks of a table with a failed write-back, %0d failed fills",
             faulted_walks, error_fills);
    $display("tb_bt_cache: %0d touches, %0d filled a line, %0d found it present, %0d faults",
             touches_sent, touch_fills, touch_hits, touch_faults);
    $display("tb_bt_cache: busy checked in %0d cycles with traffic out, low in %0d of them, %0d times high past %0d quiet cycles, %0d falls",
             busy_cycles, busy_misses, busy_stuck, BusyFallLimit, busy_falls);
    if ((busy_misses != 0) || (busy_stuck != 0)) begin
      $display("FAIL tb_bt_cache: busy does not follow the fills and write-backs");
    end
    if ((busy_cycles < 1000) || (busy_falls < 10)) begin
      $display("FAIL tb_bt_cache: too little traffic to check busy");
      errors++;
    end
    if (u_mem.protocol_errors != 0) begin
      $display("FAIL tb_bt_cache: memory model saw %0d protocol errors", u_mem.protocol_errors);
      errors++;
    end
    if ((checked_reads < 1000) || (walks_done < 10) || (frees_done < 5) || (faults_seen < 2) ||
        (held_events < 1) || (blocked_installs < 1) || (parks < 1) || (under_miss < 100) ||
        (drops_seen < 10) || (resets_done < 2) || (arounds < 2) || (refusals < 1) ||
        (stuck_reads < 1) || (faulted_walks < 2) || (touch_fills < 10) || (touch_hits < 10)) begin
      $display("FAIL tb_bt_cache: traffic too thin to cover the cache");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_bt_cache");
    end else begin
      $display("FAIL tb_bt_cache: %0d errors", errors);
      $fatal(1, "tb_bt_cache failed");
    end
    $finish;
  endtask

  // Run: directed cases, an idle reset, random traffic with a reset in it, final sweep
  initial begin
    // Drop the reset after time zero so that the asynchronous reset sees an edge
    #1 rst_ni = 1'b0;
    $display("tb_bt_cache: seed %0d", plusarg_seed());
    void'($urandom(plusarg_seed()));
    for (int k = 0; k < FillerSeqs; k++) adopt_seq(FillerSeqBase + k, FillerSlotBase + k, 1'b0);
    repeat (4) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    u_mem.set_write_latency(10, 10);
    u_mem.set_read_latency(20, 20);
    test_dr10();
    test_walk_hold();
    test_slot_reuse();
    test_own_entry();
    test_write_around();
    test_errors();
    test_failed_lines();
    test_invalidate_fill();
    test_second_copy();
    test_touch();
    test_touch_fault();
    test_failed_answer();
    idle(50);
    for (int k = 0; k < LiveTarget; k++) create_random_seq(-1);
    $display("tb_bt_cache: reset alone at cycle %0d", cycle);
    reset_with_access(3);
    plan_errors();
    $display("tb_bt_cache: random traffic from cycle %0d", cycle);
    random_phase(cycle + PhaseCycles, cycle + ResetOffset);
    final_sweep();
    judge();
  end

endmodule
