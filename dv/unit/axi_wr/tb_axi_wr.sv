// AXI write port unit test

module tb_axi_wr;
  import yr_pkg::*;
  import yr_tb_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned DrainCycles = 4000;
  localparam int unsigned Watchdog = Cycles + DrainCycles + 2000;
  localparam int unsigned StallLimit = 3000;
  localparam int unsigned PhaseCycles = 2500;
  localparam int unsigned ResetAt[2] = '{13001, 26002};
  localparam int unsigned FastStart = 30000;
  localparam int unsigned FastEnd = 33000;
  localparam int unsigned FastSettle = 300;
  localparam int unsigned RegionPages = 16;
  localparam int unsigned PageBeats = 128;
  localparam int unsigned SlverrPage = 5;
  localparam int unsigned DecerrPage = 11;
  localparam addr_t MemBase = 40'h40_0000_0000;
  localparam addr_t RegionBytes = 40'h100_0000;

  typedef logic [AXI_DATA_W-1:0] word_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;

  typedef struct {
    addr_t addr;
    int unsigned beats;
    logic [WR_COOKIE_W-1:0] cookie;
    bit err;
    access_sel_t sel;
    word_t data[$];
    strb_t strb[$];
  } burst_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  bit generating = 1'b1;
  bit fast_phase = 1'b0;

  // Shared bookkeeping of the testbench
  bit cookie_used[256];
  int unsigned cookies_in_use = 0;
  word_t expected_mem[addr_t];
  bit unknown_word[addr_t];
  int unsigned bursts_done = 0;
  int unsigned beats_done = 0;
  int unsigned errors_seen = 0;
  int unsigned last_progress = 0;
  int unsigned owed_total = 0;

  logic [NUM_WR_CLIENTS-1:0] req_valid = '0;
  wr_req_t req[NUM_WR_CLIENTS];
  logic [NUM_WR_CLIENTS-1:0] req_ready;
  logic [NUM_WR_CLIENTS-1:0] beat_valid = '0;
  wr_beat_t beat[NUM_WR_CLIENTS];
  logic [NUM_WR_CLIENTS-1:0] beat_ready;
  logic [NUM_WR_CLIENTS-1:0] rsp_valid;
  wr_rsp_t rsp;
  access_sel_t [NUM_WR_CLIENTS-1:0] req_sel = '0;
  axi_attr_cfg_t attr_cfg = '0;
  access_sel_t sel_of[addr_t];
  int unsigned attrs_checked = 0;
  int unsigned attr_changes_waiting = 0;

  logic awvalid;
  logic awready;
  logic [AXI_WID_W-1:0] awid;
  addr_t awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [AXI_PROT_W-1:0] awprot;
  logic [AXI_CACHE_W-1:0] awcache;
  logic [AXI_QOS_W-1:0] awqos;
  logic wvalid;
  logic wready;
  word_t wdata;
  strb_t wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_WID_W-1:0] bid;
  logic [1:0] bresp;
  logic arready;
  logic rvalid;
  logic [AXI_RID_W-1:0] rid;
  word_t rdata;
  logic [1:0] rresp;
  logic rlast;

  always #5 clk_i = ~clk_i;

  yr_axi_wr u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(req_valid),
      .req_i(req),
      .req_sel_i(req_sel),
      .req_ready_o(req_ready),
      .beat_valid_i(beat_valid),
      .beat_i(beat),
      .beat_ready_o(beat_ready),
      .rsp_valid_o(rsp_valid),
      .rsp_o(rsp),
      .attr_cfg_i(attr_cfg),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_awid_o(awid),
      .m_axi_awaddr_o(awaddr),
      .m_axi_awlen_o(awlen),
      .m_axi_awsize_o(awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awprot_o(awprot),
      .m_axi_awcache_o(awcache),
      .m_axi_awqos_o(awqos),
      .m_axi_wvalid_o(wvalid),
      .m_axi_wready_i(wready),
      .m_axi_wdata_o(wdata),
      .m_axi_wstrb_o(wstrb),
      .m_axi_wlast_o(wlast),
      .m_axi_bvalid_i(bvalid),
      .m_axi_bready_o(bready),
      .m_axi_bid_i(bid),
      .m_axi_bresp_i(bresp)
  );

  yr_axi_mem #(
      .ARID_W(AXI_RID_W),
      .AWID_W(AXI_WID_W)
  ) u_mem (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .m_axi_awvalid_i(awvalid),
      .m_axi_awready_o(awready),
      .m_axi_awid_i(awid),
      .m_axi_awaddr_i(awaddr),
      .m_axi_awlen_i(awlen),
      .m_axi_awsize_i(awsize),
      .m_axi_awburst_i(awburst),
      .m_axi_wvalid_i(wvalid),
      .m_axi_wready_o(wready),
      .m_axi_wdata_i(wdata),
      .m_axi_wstrb_i(wstrb),
      .m_axi_wlast_i(wlast),
      .m_axi_bvalid_o(bvalid),
      .m_axi_bready_i(bready),
      .m_axi_bid_o(bid),
      .m_axi_bresp_o(bresp),
      .m_axi_arvalid_i(1'b0),
      .m_axi_arready_o(arready),
      .m_axi_arid_i('0),
      .m_axi_araddr_i('0),
      .m_axi_arlen_i('0),
      .m_axi_arsize_i(AXI_SIZE_32B),
      .m_axi_arburst_i(AXI_BURST_INCR),
      .m_axi_rvalid_o(rvalid),
      .m_axi_rready_i(1'b1),
      .m_axi_rid_o(rid),
      .m_axi_rdata_o(rdata),
      .m_axi_rresp_o(rresp),
      .m_axi_rlast_o(rlast)
  );

  function automatic int unsigned plusarg_seed();
    int unsigned value;
    if (!$value$plusargs("seed=%d", value)) begin
      value = 1;
    end
    return value;
  endfunction

  function automatic addr_t region_base(int unsigned client);
    return MemBase + addr_t'(client) * RegionBytes;
  endfunction

  function automatic bit page_errors(addr_t addr);
    int unsigned page;
    page = int'((addr % RegionBytes) / 4096);
    return (page == SlverrPage) || (page == DecerrPage);
  endfunction

  function automatic word_t merge(word_t old, word_t data, strb_t strb);
    word_t word;
    word = old;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (strb[b]) word[b*8+:8] = data[b*8+:8];
    end
    return word;
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int i = 0; i < AXI_DATA_W / 32; i++) begin
      word[i*32+:32] = $urandom;
    end
    return word;
  endfunction

  // Mark the words of a burst whose outcome is lost
  function automatic void forget_burst(burst_t burst);
    for (int i = 0; i < burst.beats; i++) begin
      unknown_word[burst.addr+addr_t'(i*BEAT_BYTES)] = 1'b1;
    end
  endfunction

  // Settle the words of a burst from its response
  function automatic void retire_burst(int unsigned client, burst_t burst, bit err);
    for (int i = 0; i < burst.beats; i++) begin
      addr_t addr;
      word_t old;
      word_t want;
      word_t got;
      addr = burst.addr + addr_t'(i * BEAT_BYTES);
      got  = u_mem.peek(addr);
      if (err || unknown_word.exists(addr)) begin
        // Contents after an error or a lost write are undefined
        if (!err && (burst.strb[i] == '1)) begin
          unknown_word.delete(addr);
          want = burst.data[i];
          if (got !== want) begin
            $error("client %0d: word 0x%0h holds %h, expected %h", client, addr, got, want);
            errors++;
          end
        end
        expected_mem[addr] = got;
        continue;
      end
      old  = expected_mem.exists(addr) ? expected_mem[addr] : u_mem.default_word(addr);
      want = merge(old, burst.data[i], burst.strb[i]);
      if (got !== want) begin
        $error("client %0d: word 0x%0h holds %h, expected %h", client, addr, got, want);
        errors++;
      end
      expected_mem[addr] = want;
    end
  endfunction

  // Run, reset twice in mid-traffic, drain and judge
  initial begin
    $display("tb_axi_wr: seed %0d", plusarg_seed());
    void'($urandom(plusarg_seed()));
    #1;
    for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
      u_mem.add_error_range(region_base(c) + SlverrPage * 4096, region_base(c
                            ) + SlverrPage * 4096 + 4095, AXI_RESP_SLVERR, 1'b0, 1'b1);
      u_mem.add_error_range(region_base(c) + DecerrPage * 4096, region_base(c
                            ) + DecerrPage * 4096 + 4095, AXI_RESP_DECERR, 1'b0, 1'b1);
    end
    u_mem.set_ordering(1'b1, 1'b1);
    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    for (int r = 0; r < 2; r++) begin
      wait (cycle == ResetAt[r]);
      #2 rst_ni = 1'b0;
      $display("tb_axi_wr: reset in traffic at cycle %0d with %0d bursts owed", cycle, owed_total);
      repeat (3) @(posedge clk_i);
      #2 rst_ni = 1'b1;
    end
    wait (cycle == Cycles);
    generating = 1'b0;
    $display("tb_axi_wr: draining at cycle %0d", cycle);
    wait ((owed_total == 0) || (cycle == Cycles + DrainCycles));
    repeat (10) @(posedge clk_i);
    judge();
  end

  task automatic judge();
    int unsigned checked;
    if (owed_total != 0) begin
      $display("FAIL tb_axi_wr: %0d bursts never completed", owed_total);
      errors++;
    end

    // Sweep memory for words nobody meant to write
    checked = 0;
    foreach (u_mem.mem[index]) begin
      addr_t addr;
      addr = addr_t'(index) << $clog2(BEAT_BYTES);
      if (unknown_word.exists(addr)) continue;
      checked++;
      if (!expected_mem.exists(addr)) begin
        $error("memory word 0x%0h written by no burst", addr);
        errors++;
      end else if (u_mem.mem[index] !== expected_mem[addr]) begin
        $error("memory word 0x%0h holds %h, expected %h", addr, u_mem.mem[index],
               expected_mem[addr]);
        errors++;
      end
    end
    $display("tb_axi_wr: %0d bursts, %0d beats, %0d error responses, %0d words swept", bursts_done,
             beats_done, errors_seen, checked);
    $display(
        "tb_axi_wr: %0d AW cycles checked for attributes, %0d setting changes under a waiting AW",
        attrs_checked, attr_changes_waiting);
    if (attr_changes_waiting == 0) begin
      $display("FAIL tb_axi_wr: no setting changed while an AW waited");
      errors++;
    end
    if (u_mem.protocol_errors != 0) begin
      $display("FAIL tb_axi_wr: memory model saw %0d protocol errors", u_mem.protocol_errors);
      errors++;
    end
    if ((bursts_done < 500) || (errors_seen == 0)) begin
      $display("FAIL tb_axi_wr: too little traffic or no error responses");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_axi_wr");
    end else begin
      $display("FAIL tb_axi_wr: %0d errors", errors);
      $fatal(1, "tb_axi_wr failed");
    end
    $finish;
  endtask

  // Count cycles, vary the memory and watch for a hang
  initial begin
    forever begin
      @(posedge clk_i);
      cycle <= cycle + 1;
      if (cycle > Watchdog) begin
        $fatal(1, "tb_axi_wr: watchdog expired");
      end
      if ((owed_total != 0) && (cycle - last_progress > StallLimit)) begin
        $fatal(1, "tb_axi_wr: no response for %0d cycles with %0d bursts owed", StallLimit,
               owed_total);
      end
      if (cycle == FastStart) begin
        fast_phase <= 1'b1;
        u_mem.set_backpressure(0, 0, 0);
        u_mem.set_write_latency(4, 24);
        $display("tb_axi_wr: no backpressure from cycle %0d", cycle);
      end else if (cycle == FastEnd) begin
        fast_phase <= 1'b0;
      end else if (!fast_phase && ((cycle % PhaseCycles) == 0)) begin
        u_mem.set_backpressure(0, $urandom_range(60), $urandom_range(60));
        u_mem.set_write_latency(1, $urandom_range(120, 2));
      end
    end
  end

  // Watch the bus: tags, outstanding writes and W use
  initial begin
    bit open[NUM_WR_TAGS];
    int unsigned outstanding;
    int unsigned max_outstanding;
    int unsigned fast_cycles;
    int unsigned fast_beats;
    int unsigned run_cycles;
    bit aw_shown;
    axi_attr_t aw_attr;
    int unsigned attr_timer;
    aw_shown = 1'b0;
    attr_timer = 0;
    outstanding = 0;
    run_cycles = 0;
    max_outstanding = 0;
    fast_cycles = 0;
    fast_beats = 0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        foreach (open[i]) open[i] = 1'b0;
        outstanding = 0;
        if ((req_ready != '0) || (beat_ready != '0) || (rsp_valid != '0) || bready) begin
          $error("handshake in reset: req_ready %b beat_ready %b rsp_valid %b bready %b",
                 req_ready, beat_ready, rsp_valid, bready);
          errors++;
        end
        run_cycles = 0;
        aw_shown   = 1'b0;
        continue;
      end
      run_cycles++;

      // Check the attributes of the AW shown against the settings of its first cycle
      if (awvalid) begin
        axi_attr_t shown;
        shown = '{prot: awprot, cache: awcache, qos: awqos};
        if (!aw_shown) begin
          if (!sel_of.exists(awaddr)) begin
            $error("AW at 0x%0h matches no request", awaddr);
            errors++;
          end else begin
            aw_attr = expected_attr(attr_cfg, sel_of[awaddr]);
          end
        end
        if (shown !== aw_attr) begin
          $error("AW at 0x%0h: prot %0h cache %0h qos %0h, expected %0h %0h %0h", awaddr, awprot,
                 awcache, awqos, aw_attr.prot, aw_attr.cache, aw_attr.qos);
          errors++;
        end
        attrs_checked++;
      end
      aw_shown = awvalid && !awready;

      // Change the settings now and then, also while an AW waits
      if (attr_timer == 0) begin
        axi_attr_cfg_t next;
        for (int k = 0; k < NUM_ACCESS_KINDS; k++) next.kind[k] = axi_attr_t'($urandom);
        next.urgent_qos = AXI_QOS_W'($urandom);
        attr_cfg <= next;
        attr_timer = $urandom_range(60, 1);
        if (awvalid && !awready) attr_changes_waiting++;
      end else begin
        attr_timer--;
      end

      if ((run_cycles > 1) && !bready) begin
        $error("BREADY low out of reset");
        errors++;
      end
      for (int c = 0; c < NUM_WR_CLIENTS; c++) begin
        if (req_valid[c] && req_ready[c] && ((req_valid & ((1 << c) - 1)) != '0)) begin
          $error("client %0d granted over a higher-priority request %b", c, req_valid);
          errors++;
        end
      end
      if (!$onehot0(rsp_valid)) begin
        $error("responses to several clients at once: %b", rsp_valid);
        errors++;
      end
      if (bvalid && bready) begin
        if (!open[bid]) begin
          $error("B for AWID %0d with no write outstanding", bid);
          errors++;
        end
        open[bid] = 1'b0;
        outstanding--;
      end
      if (awvalid && awready) begin
        if (open[awid]) begin
          $error("AWID %0d reused before its B", awid);
          errors++;
        end
        if ((int'(awaddr[11:0]) + (int'(awlen) + 1) * BEAT_BYTES) > 4096) begin
          $error("AW at 0x%0h of %0d beats crosses 4 KiB", awaddr, awlen + 1);
          errors++;
        end
        open[awid] = 1'b1;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > NUM_WR_TAGS) begin
          $error("%0d writes outstanding", outstanding);
          errors++;
        end
      end
      if (fast_phase && (cycle > FastStart + FastSettle)) begin
        fast_cycles++;
        if (wvalid && wready) fast_beats++;
      end
      if (cycle == FastEnd) begin
        $display("tb_axi_wr: W carried a beat on %0d of %0d unthrottled cycles, %0d writes at most",
                 fast_beats, fast_cycles, max_outstanding);
        if (fast_beats * 100 < fast_cycles * 90) begin
          $display("FAIL tb_axi_wr: W busy below 90%% without backpressure");
          errors++;
        end
        if (max_outstanding != NUM_WR_TAGS) begin
          $display("FAIL tb_axi_wr: never reached %0d writes outstanding", NUM_WR_TAGS);
          errors++;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_client
    burst_t pending;
    bit has_pending = 1'b0;
    burst_t owed[int unsigned];
    wr_beat_t beats[$];
    bit word_busy[int unsigned];

    // Draw a burst in the client's own region, clear of its writes in flight
    function automatic bit draw_burst(output burst_t burst);
      int unsigned page;
      int unsigned first;
      int unsigned kind;
      int unsigned cookie;
      kind = $urandom_range(99);
      page = $urandom_range(RegionPages - 1);
      if (fast_phase) begin
        burst.beats = $urandom_range(MAX_BURST_BEATS, MAX_BURST_BEATS / 2);
      end else if (kind < 35) begin
        burst.beats = 1;
      end else if (kind < 70) begin
        burst.beats = $urandom_range(16, 2);
      end else begin
        burst.beats = $urandom_range(MAX_BURST_BEATS, 17);
      end
      if ($urandom_range(4) == 0) begin
        first = PageBeats - burst.beats;
      end else begin
        first = $urandom_range(PageBeats - burst.beats);
      end
      for (int i = 0; i < burst.beats; i++) begin
        if (word_busy.exists(page * PageBeats + first + i)) return 1'b0;
      end
      if (cookies_in_use >= 128) return 1'b0;
      do begin
        cookie = $urandom_range(255);
      end while (cookie_used[cookie]);
      cookie_used[cookie] = 1'b1;
      cookies_in_use++;
      burst.cookie = WR_COOKIE_W'(cookie);
      burst.addr = region_base(c) + addr_t'((page * PageBeats + first) * BEAT_BYTES);
      burst.err = page_errors(burst.addr);
      burst.sel.kind = access_kind_e'($urandom_range(NUM_ACCESS_KINDS - 1));
      burst.sel.urgent = ($urandom_range(3) == 0);
      burst.data.delete();
      burst.strb.delete();
      for (int i = 0; i < burst.beats; i++) begin
        word_busy[page*PageBeats+first+i] = 1'b1;
        burst.data.push_back(random_word());
        burst.strb.push_back(($urandom_range(3) == 0) ? strb_t'({$urandom, $urandom}) : '1);
      end
      return 1'b1;
    endfunction

    function automatic void release_words(burst_t burst);
      int unsigned base;
      base = int'((burst.addr - region_base(c)) / BEAT_BYTES);
      for (int i = 0; i < burst.beats; i++) begin
        word_busy.delete(base + i);
      end
      cookie_used[burst.cookie] = 1'b0;
      cookies_in_use--;
    endfunction

    // Sample the handshakes, then drive the next cycle
    initial begin
      int unsigned rate;
      void'($urandom(plusarg_seed() * 31 + c));
      rate = 50;
      req[c] = '0;
      beat[c] = '0;
      forever begin
        @(posedge clk_i);
        if (!rst_ni) begin
          foreach (owed[k]) begin
            forget_burst(owed[k]);
            release_words(owed[k]);
            owed_total--;
          end
          owed.delete();
          beats.delete();
          req_valid[c]  <= has_pending;
          beat_valid[c] <= 1'b0;
          continue;
        end

        if (req_valid[c] && req_ready[c]) begin
          sel_of[pending.addr] = pending.sel;
          owed[pending.cookie] = pending;
          owed_total++;
          for (int i = 0; i < pending.beats; i++) begin
            wr_beat_t next;
            next.data = pending.data[i];
            next.strb = pending.strb[i];
            next.last = (i == pending.beats - 1);
            beats.push_back(next);
          end
          has_pending = 1'b0;
        end

        if (beat_valid[c] && beat_ready[c]) begin
          void'(beats.pop_front());
          beats_done++;
        end

        if (rsp_valid[c]) begin
          if (!owed.exists(rsp.cookie)) begin
            $error("client %0d: response with cookie %0d not owed", c, rsp.cookie);
            errors++;
          end else begin
            burst_t done;
            done = owed[rsp.cookie];
            owed.delete(rsp.cookie);
            owed_total--;
            last_progress = cycle;
            bursts_done++;
            if (rsp.err) errors_seen++;
            if (rsp.err != done.err) begin
              $error("client %0d: burst at 0x%0h answered err %0b, expected %0b", c, done.addr,
                     rsp.err, done.err);
              errors++;
            end
            retire_burst(c, done, rsp.err);
            release_words(done);
          end
        end

        if ((cycle % PhaseCycles) == c) begin
          rate = $urandom_range(100, 5);
        end
        if (!has_pending && generating && ($urandom_range(99) < (fast_phase ? 100 : rate))) begin
          has_pending = draw_burst(pending);
        end
        req_valid[c] <= has_pending;
        if (has_pending) begin
          req[c].addr <= pending.addr;
          req[c].beats_m1 <= BEATS_W'(pending.beats - 1);
          req[c].cookie <= pending.cookie;
          req_sel[c] <= pending.sel;
        end
        beat_valid[c] <= (beats.size() != 0);
        if (beats.size() != 0) begin
          beat[c] <= beats[0];
        end
      end
    end
  end

endmodule
