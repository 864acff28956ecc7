// KV write unit testbench

module tb_kv_write;
  import yr_pkg::*;

  localparam addr_t PoolBase = 40'h10_0000_0000;
  localparam int PoolPages = 320;
  localparam addr_t OperandBase = 40'h40_0000_0000;
  localparam addr_t OperandStride = 40'h10_0000;
  localparam addr_t ValueOffset = 40'h8_0000;
  localparam int Tenant = 1;
  localparam int OtherTenant = 2;
  localparam longint WatchdogCycles = 2_000_000;
  localparam int WaitLimit = 60_000;
  localparam int ReserveLatencyLimit = 300;
  localparam int HoldCycles = 40;
  localparam int MaxErrors = 20;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int seed = 1;
  int checks = 0;

  always #5 clk_i = ~clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "FAIL: tb_kv_write watchdog at cycle %0d", cycle);
  end

  function automatic void fail(string what);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, what);
    if (errors >= MaxErrors) $fatal(1, "FAIL: tb_kv_write stopped after %0d errors", errors);
  endfunction

  // Design under test and its ports
  logic cmd_valid;
  dispatch_t cmd;
  logic cmd_ready;
  logic scratch_valid;
  scratch_req_t scratch;
  logic scratch_ready;
  logic release_valid;
  scratch_req_t release_req;
  logic release_ready;
  logic scratch_rsp_valid;
  scratch_rsp_t scratch_rsp;
  logic [NUM_TENANTS-1:0] scratch_abort;
  logic upd_valid;
  seq_upd_t upd;
  logic upd_ready;
  logic bt_req_valid;
  bt_req_t bt_req;
  logic bt_req_ready;
  logic bt_rsp_valid;
  bt_rsp_t bt_rsp;
  logic bt_rsp_ready;
  logic rsv_valid;
  reserve_req_t rsv_req;
  logic rsv_ready;
  logic rsv_rsp_valid;
  reserve_rsp_t rsv_rsp;
  logic rsv_rsp_ready;
  logic take_valid;
  alloc_req_t take_req;
  logic take_ready;
  logic take_rsp_valid;
  page_t take_rsp;
  logic take_rsp_ready;
  logic cnt_valid;
  count_req_t cnt_req;
  logic cnt_ready;
  logic cnt_rsp_valid;
  count_rsp_t cnt_rsp;
  logic cnt_rsp_ready;
  logic done_valid;
  done_t done;
  logic done_ready;

  logic [NUM_RD_CLIENTS-1:0] rd_req_valid;
  rd_req_t [NUM_RD_CLIENTS-1:0] rd_req;
  logic [NUM_RD_CLIENTS-1:0] rd_req_ready;
  rd_word_t rd_word;
  logic [NUM_RD_CLIENTS-1:0] rd_word_valid;
  logic [NUM_RD_CLIENTS-1:0] rd_word_ready;
  logic [NUM_WR_CLIENTS-1:0] wr_req_valid;
  wr_req_t wr_req[NUM_WR_CLIENTS];
  logic [NUM_WR_CLIENTS-1:0] wr_req_ready;
  logic [NUM_WR_CLIENTS-1:0] wr_beat_valid;
  wr_beat_t wr_beat[NUM_WR_CLIENTS];
  logic [NUM_WR_CLIENTS-1:0] wr_beat_ready;
  logic [NUM_WR_CLIENTS-1:0] wr_rsp_valid;
  wr_rsp_t wr_rsp;

  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [AXI_WID_W-1:0] awid, bid;
  logic [AXI_RID_W-1:0] arid, rid;
  addr_t awaddr, araddr;
  logic [AXI_LEN_W-1:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [AXI_DATA_W-1:0] wdata, rdata;
  logic [AXI_STRB_W-1:0] wstrb;

  yr_kv_write u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .pool_base_i            (PoolBase),
      .cmd_valid_i            (cmd_valid),
      .cmd_i                  (cmd),
      .cmd_ready_o            (cmd_ready),
      .scratch_valid_i        (scratch_valid),
      .scratch_i              (scratch),
      .scratch_ready_o        (scratch_ready),
      .scratch_release_valid_i(release_valid),
      .scratch_release_i      (release_req),
      .scratch_release_ready_o(release_ready),
      .scratch_rsp_valid_o    (scratch_rsp_valid),
      .scratch_rsp_o          (scratch_rsp),
      .scratch_abort_i        (scratch_abort),
      .upd_valid_o            (upd_valid),
      .upd_o                  (upd),
      .upd_ready_i            (upd_ready),
      .bt_req_valid_o         (bt_req_valid),
      .bt_req_o               (bt_req),
      .bt_req_ready_i         (bt_req_ready),
      .bt_rsp_valid_i         (bt_rsp_valid),
      .bt_rsp_i               (bt_rsp),
      .bt_rsp_ready_o         (bt_rsp_ready),
      .rsv_valid_o            (rsv_valid),
      .rsv_req_o              (rsv_req),
      .rsv_ready_i            (rsv_ready),
      .rsv_rsp_valid_i        (rsv_rsp_valid),
      .rsv_rsp_i              (rsv_rsp),
      .rsv_rsp_ready_o        (rsv_rsp_ready),
      .take_valid_o           (take_valid),
      .take_req_o             (take_req),
      .take_ready_i           (take_ready),
      .take_rsp_valid_i       (take_rsp_valid),
      .take_rsp_i             (take_rsp),
      .take_rsp_ready_o       (take_rsp_ready),
      .cnt_valid_o            (cnt_valid),
      .cnt_req_o              (cnt_req),
      .cnt_ready_i            (cnt_ready),
      .cnt_rsp_valid_i        (cnt_rsp_valid),
      .cnt_rsp_i              (cnt_rsp),
      .cnt_rsp_ready_o        (cnt_rsp_ready),
      .rd_req_valid_o         (rd_req_valid[RD_KVW]),
      .rd_req_o               (rd_req[RD_KVW]),
      .rd_req_ready_i         (rd_req_ready[RD_KVW]),
      .rd_word_valid_i        (rd_word_valid[RD_KVW]),
      .rd_word_i              (rd_word),
      .rd_word_ready_o        (rd_word_ready[RD_KVW]),
      .wr_req_valid_o         (wr_req_valid[WR_KVW]),
      .wr_req_o               (wr_req[WR_KVW]),
      .wr_req_ready_i         (wr_req_ready[WR_KVW]),
      .wr_beat_valid_o        (wr_beat_valid[WR_KVW]),
      .wr_beat_o              (wr_beat[WR_KVW]),
      .wr_beat_ready_i        (wr_beat_ready[WR_KVW]),
      .wr_rsp_valid_i         (wr_rsp_valid[WR_KVW]),
      .wr_rsp_i               (wr_rsp),
      .done_valid_o           (done_valid),
      .done_o                 (done),
      .done_ready_i           (done_ready)
  );

  // Idle read and write clients
  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_rd_idle
    if (c != RD_KVW) begin : g_tie
      assign rd_req_valid[c] = 1'b0;
      assign rd_req[c] = '0;
      assign rd_word_ready[c] = 1'b1;
    end
  end

  for (genvar c = 0; c < NUM_WR_CLIENTS; c++) begin : g_wr_idle
    if (c != WR_KVW) begin : g_tie
      assign wr_req_valid[c] = 1'b0;
      assign wr_req[c] = '0;
      assign wr_beat_valid[c] = 1'b0;
      assign wr_beat[c] = '0;
    end
  end

  yr_rd_path u_rd_path (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (rd_req_valid),
      .req_i          (rd_req),
      .req_sel_i      ('0),
      .req_ready_o    (rd_req_ready),
      .word_o         (rd_word),
      .stream_is_v_o  (),
      .word_valid_o   (rd_word_valid),
      .word_ready_i   (rd_word_ready),
      .hold_i         (1'b0),
      .stream_held_i  (1'b0),
      .stream_ctx_i   ('0),
      .loading_i      ('0),
      .stream_tags_o  (),
      .attr_cfg_i     ('0),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arprot_o (),
      .m_axi_arcache_o(),
      .m_axi_arqos_o  (),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast)
  );

  yr_axi_wr u_axi_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (wr_req_valid),
      .req_i          (wr_req),
      .req_sel_i      ('0),
      .req_ready_o    (wr_req_ready),
      .beat_valid_i   (wr_beat_valid),
      .beat_i         (wr_beat),
      .beat_ready_o   (wr_beat_ready),
      .rsp_valid_o    (wr_rsp_valid),
      .rsp_o          (wr_rsp),
      .attr_cfg_i     ('0),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awprot_o (),
      .m_axi_awcache_o(),
      .m_axi_awqos_o  (),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp)
  );

  yr_axi_mem #(
      .ARID_W(AXI_RID_W),
      .AWID_W(AXI_WID_W)
  ) u_mem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_axi_awvalid_i(awvalid),
      .m_axi_awready_o(awready),
      .m_axi_awid_i   (awid),
      .m_axi_awaddr_i (awaddr),
      .m_axi_awlen_i  (awlen),
      .m_axi_awsize_i (awsize),
      .m_axi_awburst_i(awburst),
      .m_axi_wvalid_i (wvalid),
      .m_axi_wready_o (wready),
      .m_axi_wdata_i  (wdata),
      .m_axi_wstrb_i  (wstrb),
      .m_axi_wlast_i  (wlast),
      .m_axi_bvalid_o (bvalid),
      .m_axi_bready_i (bready),
      .m_axi_bid_o    (bid),
      .m_axi_bresp_o  (bresp),
      .m_axi_arvalid_i(arvalid),
      .m_axi_arready_o(arready),
      .m_axi_arid_i   (arid),
      .m_axi_araddr_i (araddr),
      .m_axi_arlen_i  (arlen),
      .m_axi_arsize_i (arsize),
      .m_axi_arburst_i(arburst),
      .m_axi_rvalid_o (rvalid),
      .m_axi_rready_i (rready),
      .m_axi_rid_o    (rid),
      .m_axi_rdata_o  (rdata),
      .m_axi_rresp_o  (rresp),
      .m_axi_rlast_o  (rlast)
  );

  // Settings of the port models
  int ready_pct = 100;
  int max_latency = 1;

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int latency();
    return 1 + ($urandom % max_latency);
  endfunction

  // Reference state: sequences, block tables, page counts and charges
  typedef struct {
    bit live;
    int tenant;
    int length;
    int draft;
    int slot;
    int offset;
    lock_e lock;
  } seq_model_t;

  seq_model_t seqs[NUM_SEQS];
  int table_entry[int];
  addr_t source_key[int];
  addr_t source_value[int];
  int page_count[PoolPages];
  int page_owner[PoolPages];
  int page_list[PoolPages];
  bit page_placed[PoolPages];
  int free_pages[$];
  int used[NUM_TENANTS];
  int limit[NUM_TENANTS];
  int reserved[NUM_TENANTS];
  bit bt_error_entry[int];
  bit bt_read_error_entry[int];
  seq_entry_t table_view[NUM_SEQS];

  function automatic int entry_key(int seq, int block);
    return seq * MAX_SEQ_PAGES + block;
  endfunction

  function automatic int row_key(int seq, int position);
    return seq * 65536 + position;
  endfunction

  function automatic addr_t key_base(int seq);
    return OperandBase + addr_t'(seq) * OperandStride;
  endfunction

  function automatic void reset_model();
    for (int s = 0; s < NUM_SEQS; s++) begin
      seqs[s] = '{
          live: 0,
          tenant: 0,
          length: 0,
          draft: 0,
          slot: 0,
          offset: 0,
          lock: LOCK_IDLE
      };
      table_view[s] = '0;
    end
    table_entry.delete();
    source_key.delete();
    source_value.delete();
    bt_error_entry.delete();
    bt_read_error_entry.delete();
    free_pages.delete();
    for (int p = 0; p < PoolPages; p++) begin
      page_count[p]  = 0;
      page_owner[p]  = 0;
      page_placed[p] = 1'b0;
      free_pages.push_back((p * 37) % PoolPages);
    end
    for (int t = 0; t < NUM_TENANTS; t++) begin
      used[t] = 0;
      limit[t] = PoolPages;
      reserved[t] = 0;
    end
  endfunction

  // Sequence table: take updates and keep the view they build
  logic [NUM_SEQS-1:0] completed = '0;
  int done_queue_total = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      upd_ready <= 1'b0;
    end else begin
      if (upd_valid && upd_ready) begin
        if (upd.write_live || upd.write_fault) fail("update writes live or fault");
        if (upd.write_fields) begin
          table_view[upd.seq].length = upd.entry.length;
          table_view[upd.seq].draft  = upd.entry.draft;
          if (upd.entry.tenant != tenant_t'(seqs[upd.seq].tenant) ||
              upd.entry.slot != slot_t'(seqs[upd.seq].slot) ||
              upd.entry.list_offset != 4'(seqs[upd.seq].offset)) begin
            fail($sformatf("seq %0d: update changes tenant, slot or list offset", upd.seq));
          end
        end
        if (upd.write_lock) begin
          if (!completed[upd.seq]) begin
            fail($sformatf("seq %0d unlocked before its completion was taken", upd.seq));
          end
          completed[upd.seq] = 1'b0;
          table_view[upd.seq].lock = upd.entry.lock;
        end
      end
      upd_ready <= chance(ready_pct);
    end
  end

  // Block-table cache: one request at a time, answered in order
  bit bt_busy = 1'b0;
  bt_req_t bt_held;
  longint bt_due;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      bt_busy = 1'b0;
      bt_req_ready <= 1'b0;
      bt_rsp_valid <= 1'b0;
    end else begin
      if (bt_rsp_valid && bt_rsp_ready) begin
        bt_rsp_valid <= 1'b0;
        bt_busy = 1'b0;
      end
      if (bt_req_valid && bt_req_ready) begin
        bt_held = bt_req;
        bt_busy = 1'b1;
        bt_due  = cycle + latency();
        check_table_request(bt_req);
      end
      if (bt_busy && !bt_rsp_valid && cycle >= bt_due) begin
        bt_rsp_valid <= 1'b1;
        bt_rsp.err   <= 1'b0;
        if (bt_held.write && bt_error_entry.exists(entry_key(bt_held.seq, bt_held.block))) begin
          bt_rsp.page <= bt_held.page;
          bt_rsp.err  <= 1'b1;
        end else if (bt_held.write) begin
          table_entry[entry_key(bt_held.seq, bt_held.block)] = bt_held.page;
          bt_rsp.page <= bt_held.page;
        end else if (bt_error_entry.exists(
                entry_key(bt_held.seq, bt_held.block)
            ) || bt_read_error_entry.exists(
                entry_key(bt_held.seq, bt_held.block)
            )) begin
          bt_rsp.page <= '1;
          bt_rsp.err  <= 1'b1;
        end else begin
          bt_rsp.page <= page_t'(table_entry[entry_key(bt_held.seq, bt_held.block)]);
        end
      end
      bt_req_ready <= !bt_busy && chance(ready_pct);
    end
  end

  function automatic void check_table_request(bt_req_t request);
    int seq = request.seq;
    int block = request.block;
    if (!seqs[seq].live) fail($sformatf("table access of dead seq %0d", seq));
    if (request.slot != slot_t'(seqs[seq].slot)) fail("table access with a wrong slot");
    if (!request.write) begin
      if (!table_entry.exists(entry_key(seq, block))) begin
        fail($sformatf("seq %0d: read of block %0d never written", seq, block));
        table_entry[entry_key(seq, block)] = 0;
      end
      return;
    end
    if (request.page >= page_t'(PoolPages) || page_count[request.page] == 0) begin
      fail($sformatf("seq %0d: block %0d set to page %0d, not handed out", seq, block, request.page
           ));
      return;
    end
    if (!page_placed[request.page]) begin
      page_placed[request.page] = 1'b1;
      if (page_list[request.page] != ((block + seqs[seq].offset) % NUM_FREE_LISTS)) begin
        fail($sformatf("seq %0d: block %0d taken from list %0d", seq, block, page_list[request.page]
             ));
      end
    end
    if (request.no_fill && ((block % BT_LINE_ENTRIES) != 0 ||
                            block * PAGE_TOKENS < seqs[seq].length + seqs[seq].draft)) begin
      fail($sformatf("seq %0d: no_fill on block %0d of a line in use", seq, block));
    end
  endfunction

  // Page allocator: reservations, takes and counts, each answered in order
  typedef struct {
    reserve_req_t request;
    longint due;
  } rsv_pending_t;
  typedef struct {
    alloc_req_t request;
    longint due;
  } take_pending_t;
  typedef struct {
    count_req_t request;
    longint due;
  } cnt_pending_t;

  rsv_pending_t  rsv_queue [$];
  take_pending_t take_queue[$];
  cnt_pending_t  cnt_queue [$];

  function automatic void release_page(int page);
    page_count[page]--;
    if (page_count[page] < 0) fail($sformatf("page %0d decremented below zero", page));
    if (page_count[page] == 0) begin
      used[page_owner[page]]--;
      page_placed[page] = 1'b0;
      free_pages.push_back(page);
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rsv_queue.delete();
      take_queue.delete();
      cnt_queue.delete();
      rsv_ready <= 1'b0;
      take_ready <= 1'b0;
      cnt_ready <= 1'b0;
      rsv_rsp_valid <= 1'b0;
      take_rsp_valid <= 1'b0;
      cnt_rsp_valid <= 1'b0;
    end else begin
      if (rsv_rsp_valid && rsv_rsp_ready) rsv_rsp_valid <= 1'b0;
      if (take_rsp_valid && take_rsp_ready) take_rsp_valid <= 1'b0;
      if (cnt_rsp_valid && cnt_rsp_ready) cnt_rsp_valid <= 1'b0;
      if (rsv_valid && rsv_ready) rsv_queue.push_back('{rsv_req, cycle + latency()});
      if (take_valid && take_ready) take_queue.push_back('{take_req, cycle + latency()});
      if (cnt_valid && cnt_ready) cnt_queue.push_back('{cnt_req, cycle + latency()});

      if ((!rsv_rsp_valid || rsv_rsp_ready) && rsv_queue.size() != 0 &&
          cycle >= rsv_queue[0].due) begin
        reserve_req_t request;
        int total;
        request = rsv_queue.pop_front().request;
        total   = 0;
        for (int t = 0; t < NUM_TENANTS; t++) total += used[t];
        rsv_rsp_valid  <= 1'b1;
        rsv_rsp.status <= ST_OK;
        if (request.op == RSV_RELEASE) begin
          used[request.tenant] -= int'(request.pages);
          reserved[request.tenant] -= int'(request.pages);
          if (reserved[request.tenant] < 0) fail("release of pages never reserved");
        end else if (used[request.tenant] + int'(request.pages) > limit[request.tenant]) begin
          rsv_rsp.status <= ST_QUOTA_EXCEEDED;
        end else if (total + int'(request.pages) > PoolPages) begin
          rsv_rsp.status <= ST_POOL_EMPTY;
        end else begin
          used[request.tenant] += int'(request.pages);
          reserved[request.tenant] += int'(request.pages);
        end
      end

      if ((!take_rsp_valid || take_rsp_ready) && take_queue.size() != 0 &&
          cycle >= take_queue[0].due) begin
        alloc_req_t request;
        int page;
        request = take_queue.pop_front().request;
        if (reserved[request.tenant] == 0) fail("page taken without a reservation");
        reserved[request.tenant]--;
        page = free_pages.pop_front();
        page_count[page] = 1;
        page_owner[page] = request.tenant;
        page_list[page] = request.list;
        page_placed[page] = 1'b0;
        take_rsp_valid <= 1'b1;
        take_rsp <= page_t'(page);
      end

      if ((!cnt_rsp_valid || cnt_rsp_ready) && cnt_queue.size() != 0 &&
          cycle >= cnt_queue[0].due) begin
        count_req_t request;
        int page;
        request = cnt_queue.pop_front().request;
        page = int'(request.page);
        if (page >= PoolPages || page_count[page] == 0) begin
          fail($sformatf("count request on page %0d, not handed out", page));
        end else if (request.op == CNT_DEC) begin
          release_page(page);
        end else if (request.op != CNT_READ) begin
          fail("unexpected count increment");
        end
        cnt_rsp_valid <= 1'b1;
        cnt_rsp <= '0;
        cnt_rsp.page <= request.page;
        cnt_rsp.count <= count_t'(page_count[page]);
      end

      rsv_ready  <= chance(ready_pct);
      take_ready <= chance(ready_pct);
      cnt_ready  <= chance(ready_pct);
    end
  end

  // Outcomes
  done_t done_queue[$];
  scratch_rsp_t event_queue[$];
  int hold_age = 0;
  int held_completions = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      done_ready <= 1'b0;
      done_queue.delete();
      event_queue.delete();
      completed = '0;
      hold_age = 0;
    end else begin
      if (done_valid && done_ready) begin
        done_queue.push_back(done);
        completed[done.seq[SEQ_W-1:0]] = 1'b1;
      end
      if (scratch_rsp_valid) event_queue.push_back(scratch_rsp);

      // Hold every third completion for a while, then answer at random
      if (done_valid && done_ready) begin
        hold_age = 0;
        done_ready <= chance(ready_pct);
      end else if (done_valid && (done_queue_total % 3 == 0) && (hold_age < HoldCycles)) begin
        done_ready <= 1'b0;
        hold_age++;
        if (hold_age == HoldCycles) held_completions++;
      end else begin
        done_ready <= chance(ready_pct);
      end
      if (done_valid && done_ready) done_queue_total++;
    end
  end

  // Nothing of a command is unlocked while its completion waits
  a_no_unlock_before_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (done_valid && !done_ready) |-> !(upd_valid && upd.write_lock))
  else fail("sequence unlock offered while the completion waits");

  // Steps run from one loop, so that each driver task has a single call site and the compiled
  // model stays small
  typedef enum {
    STEP_NEW,
    STEP_FORK,
    STEP_APPEND,
    STEP_APPEND_START,
    STEP_APPEND_FINISH,
    STEP_ACCEPT,
    STEP_TREE,
    STEP_TREE_TIMED,
    STEP_RELEASE,
    STEP_END_TREE,
    STEP_CHECK,
    STEP_WAIT,
    STEP_LIMIT,
    STEP_FILL_POOL,
    STEP_SOURCE_ERROR,
    STEP_WRITE_ERROR,
    STEP_PAGE_ERROR,
    STEP_TABLE_ERROR,
    STEP_NEW_BLOCK_ERROR,
    STEP_NEW_BLOCK_READ_ERROR,
    STEP_CLEAR_ERRORS,
    STEP_COPY_KEPT,
    STEP_SHARED_KEPT,
    STEP_JOB_ABORT,
    STEP_RESET,
    STEP_MEMORY
  } step_e;

  typedef struct {
    step_e kind;
    int seq;
    int value;
    logic [63:0] path;
    status_e first;
    status_e second;
    string label;
  } step_t;

  step_t script[$];
  int ring_index = 0;
  addr_t append_key[NUM_SEQS];
  int append_tokens[NUM_SEQS];
  status_e append_expected[NUM_SEQS];
  longint append_start[NUM_SEQS];
  int reserve_cycles_max = 0;

  function automatic void add(step_e kind, int seq = 0, int value = 0, logic [63:0] path = '0,
                              status_e first = ST_OK, status_e second = ST_OK, string label = "");
    script.push_back('{kind, seq, value, path, first, second, label});
  endfunction

  function automatic void check(string label);
    add(STEP_CHECK, 0, 0, '0, ST_OK, ST_OK, label);
  endfunction

  function automatic void script_appends(int base);
    int sizes[6] = '{1, 15, 16, 17, 37, 300};
    add(STEP_NEW, base, Tenant);
    foreach (sizes[i]) begin
      add(STEP_APPEND, base, sizes[i]);
      check($sformatf("APPEND %0d tokens on seq %0d", sizes[i], base));
    end
    add(STEP_NEW, base + 1, OtherTenant);
    add(STEP_APPEND, base + 1, 37);
    check($sformatf("APPEND 37 tokens on fresh seq %0d", base + 1));
  endfunction

  function automatic void script_cow(int base);
    add(STEP_NEW, base, Tenant);
    add(STEP_APPEND, base, 37);
    add(STEP_FORK, base, base + 1);
    add(STEP_APPEND, base + 1, 20);
    check("APPEND on a shared partial page");
    add(STEP_APPEND, base, 5);
    check("APPEND on the partial page after its copy");
    add(STEP_FORK, base, base + 2);
    add(STEP_TREE, base + 2, 23);
    add(STEP_END_TREE, base + 2);
    check("TREE draft rows with copy-on-write");
    add(STEP_ACCEPT, base + 2, 0, 64'h885);
    check("ACCEPT of path 0, 2, 7, 11");
  endfunction

  function automatic void script_chain(int base);
    add(STEP_NEW, base, Tenant);
    add(STEP_APPEND, base, 10);
    add(STEP_TREE, base, 64);
    add(STEP_END_TREE, base);
    add(STEP_ACCEPT, base, 0, ~64'h1);
    check("ACCEPT of a 63-row chain moved across page boundaries");
    add(STEP_TREE, base, 64);
    add(STEP_END_TREE, base);
    add(STEP_ACCEPT, base, 0, '1);
    check("ACCEPT of a 64-deep chain in place");
    add(STEP_TREE, base, 40);
    add(STEP_END_TREE, base);
    add(STEP_ACCEPT, base, 0, 64'h0);
    check("ACCEPT of an empty path");
    add(STEP_TREE, base, 50);
    add(STEP_END_TREE, base);
    add(STEP_ACCEPT, base, 0, 64'h0002_0000_F0F0_0000);
    check("ACCEPT of a path with runs and gaps");
    add(STEP_TREE, base, 30);
    add(STEP_RELEASE, base);
    add(STEP_END_TREE, base);
    check("release of draft rows");
  endfunction

  function automatic void script_refusals(int base);
    add(STEP_NEW, base, OtherTenant);
    add(STEP_APPEND, base, 20);
    add(STEP_LIMIT, base, 1);
    add(STEP_APPEND, base, 40, '0, ST_QUOTA_EXCEEDED);
    add(STEP_TREE, base, 40, '0, ST_QUOTA_EXCEEDED);
    add(STEP_END_TREE, base);
    add(STEP_LIMIT, base, 0);
    check("APPEND and TREE over the limit");
    add(STEP_FILL_POOL, 0, 2);
    add(STEP_APPEND, base, 60, '0, ST_POOL_EMPTY);
    add(STEP_TREE, base, 60, '0, ST_POOL_EMPTY);
    add(STEP_END_TREE, base);
    add(STEP_FILL_POOL, 0, 0);
    check("APPEND and TREE on an empty pool");
  endfunction

  function automatic void script_errors(int base);
    add(STEP_NEW, base, Tenant);
    add(STEP_APPEND, base, 9);
    add(STEP_SOURCE_ERROR, base, 40);
    add(STEP_APPEND, base, 100, '0, ST_AXI_ERROR);
    add(STEP_CLEAR_ERRORS);
    check("APPEND with a failed source read");
    add(STEP_FORK, base, base + 1);
    add(STEP_SOURCE_ERROR, base + 1, 30);
    add(STEP_APPEND, base + 1, 50, '0, ST_AXI_ERROR);
    add(STEP_CLEAR_ERRORS);
    add(STEP_COPY_KEPT, base + 1, base);
    check("APPEND whose copy-on-write stays after a failed row copy");
    add(STEP_WRITE_ERROR);
    add(STEP_TREE, base, 20, '0, ST_OK, ST_AXI_ERROR);
    add(STEP_CLEAR_ERRORS);
    add(STEP_RELEASE, base);
    add(STEP_END_TREE, base);
    check("TREE draft rows with failed writes, then released");
    add(STEP_FORK, base, base + 2);
    add(STEP_PAGE_ERROR, base, 0);
    add(STEP_TREE, base + 2, 10, '0, ST_AXI_ERROR);
    add(STEP_CLEAR_ERRORS);
    add(STEP_END_TREE, base + 2);
    check("TREE whose copy-on-write read fails");
    add(STEP_TREE, base, 30);
    add(STEP_END_TREE, base);
    add(STEP_TABLE_ERROR, base, 1);
    add(STEP_ACCEPT, base, 0, 64'h6, ST_AXI_ERROR);
    add(STEP_CLEAR_ERRORS);
    check("ACCEPT with a failed table lookup");
    add(STEP_ACCEPT, base, 0, 64'h6);
    check("ACCEPT after the failed one");
    add(STEP_NEW_BLOCK_ERROR, base, 2);
    add(STEP_APPEND, base, 70, '0, ST_AXI_ERROR);
    add(STEP_CLEAR_ERRORS);
    check("APPEND whose third table entry fails");
    add(STEP_NEW_BLOCK_ERROR, base, 1);
    add(STEP_TREE, base, 40, '0, ST_AXI_ERROR);
    add(STEP_CLEAR_ERRORS);
    add(STEP_END_TREE, base);
    check("TREE whose second table entry fails");
    add(STEP_FORK, base, base + 3);
    add(STEP_JOB_ABORT, base + 3, 1);
    add(STEP_TREE, base + 3, 10, '0, ST_AXI_ERROR);
    add(STEP_JOB_ABORT, base + 3, 0);
    add(STEP_END_TREE, base + 3);
    add(STEP_SHARED_KEPT, base + 3, base);
    check("TREE on a shared partial page whose job failed before its reservation");
  endfunction

  // Undo and release that would have to read their pages back through a failing cache refill
  function automatic void script_undo_reads(int base);
    add(STEP_NEW, base, Tenant);
    add(STEP_APPEND, base, 9);
    add(STEP_NEW_BLOCK_READ_ERROR, base, 1);
    add(STEP_SOURCE_ERROR, base, 60);
    add(STEP_APPEND, base, 100, '0, ST_AXI_ERROR);
    add(STEP_CLEAR_ERRORS);
    check("APPEND undone while reads of its second new block fail");
    add(STEP_WRITE_ERROR);
    add(STEP_TREE, base, 40, '0, ST_OK, ST_AXI_ERROR);
    add(STEP_CLEAR_ERRORS);
    add(STEP_NEW_BLOCK_READ_ERROR, base, 0);
    add(STEP_NEW_BLOCK_READ_ERROR, base, 2);
    add(STEP_RELEASE, base);
    add(STEP_CLEAR_ERRORS);
    add(STEP_END_TREE, base);
    check("TREE draft pages released while reads of two of them fail");
    add(STEP_APPEND, base, 30);
    check("APPEND after both");
  endfunction

  function automatic void script_concurrent(int base);
    add(STEP_NEW, base, Tenant);
    add(STEP_NEW, base + 1, OtherTenant);
    add(STEP_APPEND, base + 1, 16);
    add(STEP_APPEND_START, base, 300);
    add(STEP_WAIT, 0, 400);
    add(STEP_TREE_TIMED, base + 1, 40);
    add(STEP_END_TREE, base + 1);
    add(STEP_APPEND_FINISH, base);
    check("TREE draft rows beside a long APPEND");
  endfunction

  // Present a second command while the first one runs, so it must wait for the command context.
  // The wait keeps the new command clear of the handshake edge of the first.
  function automatic void script_back_to_back(int base);
    add(STEP_NEW, base, Tenant);
    add(STEP_NEW, base + 1, OtherTenant);
    add(STEP_APPEND_START, base, 300);
    add(STEP_WAIT, 0, 1);
    add(STEP_APPEND_START, base + 1, 20);
    add(STEP_APPEND_FINISH, base);
    add(STEP_APPEND_FINISH, base + 1);
    check("APPEND presented while another APPEND runs");
  endfunction

  function automatic void script_reset(int base);
    add(STEP_NEW, base, Tenant);
    add(STEP_APPEND_START, base, 300);
    add(STEP_WAIT, 0, 1500);
    add(STEP_RESET, base, 17);
    add(STEP_APPEND_FINISH, base);
    check("APPEND presented in the first cycle after reset");
  endfunction

  // Drivers
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk_i);
  endtask

  function automatic seq_entry_t entry_of(int seq);
    seq_entry_t entry;
    entry = '0;
    entry.live = 1'b1;
    entry.lock = LOCK_BUSY;
    entry.tenant = tenant_t'(seqs[seq].tenant);
    entry.length = len_t'(seqs[seq].length);
    entry.draft = NODE_CNT_W'(seqs[seq].draft);
    entry.slot = slot_t'(seqs[seq].slot);
    entry.list_offset = 4'(seqs[seq].offset);
    return entry;
  endfunction

  function automatic void present_cmd(opcode_e opcode, int seq, int count, addr_t key,
                                      logic [63:0] path);
    dispatch_t request;
    request = '0;
    request.cmd.opcode = opcode;
    request.cmd.tenant = tenant_t'(seqs[seq].tenant);
    request.cmd.index = ring_idx_t'(ring_index);
    request.cmd.seq = seq_t'(seq);
    request.cmd.count = len_t'(count);
    request.cmd.path = path;
    request.cmd.addr0 = key;
    request.cmd.addr1 = key + ValueOffset;
    request.cmd.length = len_t'(seqs[seq].length);
    request.entry = entry_of(seq);
    ring_index++;
    seqs[seq].lock = LOCK_BUSY;
    table_view[seq].lock = LOCK_BUSY;
    cmd <= request;
    cmd_valid <= 1'b1;
  endfunction

  task automatic await_cmd();
    @(posedge clk_i);
    while (!cmd_ready) @(posedge clk_i);
    cmd_valid <= 1'b0;
  endtask

  task automatic wait_done(output done_t outcome);
    int waited = 0;
    while (done_queue.size() == 0) begin
      @(posedge clk_i);
      if (++waited > WaitLimit) $fatal(1, "FAIL: no completion after %0d cycles", WaitLimit);
    end
    outcome = done_queue.pop_front();
  endtask

  // Wait for the unlock that follows a completion
  task automatic wait_unlock(int seq);
    int waited = 0;
    while (table_view[seq].lock != LOCK_IDLE) begin
      @(posedge clk_i);
      if (++waited > WaitLimit) $fatal(1, "FAIL: seq %0d not unlocked after %0d cycles", seq, WaitLimit);
    end
  endtask

  task automatic wait_event(int seq, scratch_event_e kind, output status_e status);
    int waited = 0;
    while (event_queue.size() == 0) begin
      @(posedge clk_i);
      if (++waited > WaitLimit) $fatal(1, "FAIL: no scratch event after %0d cycles", WaitLimit);
    end
    if (event_queue[0].seq != seq_t'(seq) || event_queue[0].event_kind != kind) begin
      fail($sformatf(
           "scratch event %s for seq %0d, expected %s for seq %0d",
           event_queue[0].event_kind.name(),
           event_queue[0].seq,
           kind.name(),
           seq
           ));
    end
    status = event_queue.pop_front().status;
  endtask

  function automatic scratch_req_t scratch_of(int seq, int nodes);
    scratch_req_t request;
    request.tenant = tenant_t'(seqs[seq].tenant);
    request.seq = seq_t'(seq);
    request.entry = entry_of(seq);
    request.key_addr = key_base(seq) + 40'h4_0000;
    request.value_addr = key_base(seq) + ValueOffset + 40'h4_0000;
    request.nodes = NODE_CNT_W'(nodes);
    return request;
  endfunction

  // Model steps that the design is expected to make
  function automatic int blocks_of(int rows);
    return (rows + PAGE_TOKENS - 1) / PAGE_TOKENS;
  endfunction

  function automatic void model_rows(int seq, int first, int rows, addr_t key, addr_t value);
    for (int j = 0; j < rows; j++) begin
      source_key[row_key(seq, first+j)]   = key + addr_t'(j * ROW_BYTES);
      source_value[row_key(seq, first+j)] = value + addr_t'(j * ROW_BYTES);
    end
  endfunction

  function automatic void new_seq(int seq, int tenant);
    seqs[seq] = '{
        live: 1,
        tenant: tenant,
        length: 0,
        draft: 0,
        slot: seq + 100,
        offset: seq % 16,
        lock: LOCK_IDLE
    };
    table_view[seq] = entry_of(seq);
    table_view[seq].lock = LOCK_IDLE;
  endfunction

  // Fork as the walk engine does it, with the same table and rows and every page count up by one
  function automatic void fork_seq(int parent, int child);
    seqs[child] = seqs[parent];
    seqs[child].slot = child + 100;
    table_view[child] = entry_of(child);
    table_view[child].lock = LOCK_IDLE;
    for (int b = 0; b < blocks_of(seqs[parent].length); b++) begin
      int page = table_entry[entry_key(parent, b)];
      table_entry[entry_key(child, b)] = page;
      page_count[page]++;
    end
    for (int p = 0; p < seqs[parent].length; p++) begin
      source_key[row_key(child, p)]   = source_key[row_key(parent, p)];
      source_value[row_key(child, p)] = source_value[row_key(parent, p)];
    end
  endfunction

  // Checks of the whole state after a step
  function automatic void check_rows(int seq, int rows);
    for (int p = 0; p < rows; p++) begin
      int page;
      addr_t key_row;
      if (!table_entry.exists(entry_key(seq, p / PAGE_TOKENS))) begin
        fail($sformatf("seq %0d: no table entry for position %0d", seq, p));
        return;
      end
      page = table_entry[entry_key(seq, p/PAGE_TOKENS)];
      key_row = PoolBase + addr_t'(page) * PAGE_BYTES + addr_t'(p % PAGE_TOKENS) * ROW_BYTES;
      for (int b = 0; b < ROW_BEATS; b++) begin
        addr_t offset = addr_t'(b * BEAT_BYTES);
        checks++;
        if (u_mem.peek(key_row + offset) !== u_mem.peek(source_key[row_key(seq, p)] + offset)) begin
          fail($sformatf("seq %0d: K row %0d beat %0d differs (page %0d)", seq, p, b, page));
          return;
        end
        if (u_mem.peek(
                key_row + KV_HALF_BYTES + offset
            ) !== u_mem.peek(
                source_value[row_key(seq, p)] + offset
            )) begin
          fail($sformatf("seq %0d: V row %0d beat %0d differs (page %0d)", seq, p, b, page));
          return;
        end
      end
    end
  endfunction

  function automatic void check_state(string step);
    int references[int];
    int held[NUM_TENANTS];
    int errors_before = errors;
    for (int s = 0; s < NUM_SEQS; s++) begin
      if (!seqs[s].live) continue;
      if (table_view[s].length != len_t'(seqs[s].length) ||
          table_view[s].draft != NODE_CNT_W'(seqs[s].draft)) begin
        fail($sformatf(
             "%s: seq %0d holds L %0d S %0d, expected L %0d S %0d",
             step,
             s,
             table_view[s].length,
             table_view[s].draft,
             seqs[s].length,
             seqs[s].draft
             ));
      end
      if (table_view[s].lock != seqs[s].lock) begin
        fail($sformatf(
             "%s: seq %0d lock %s, expected %s",
             step,
             s,
             table_view[s].lock.name(),
             seqs[s].lock.name()
             ));
      end
      for (int b = 0; b < blocks_of(seqs[s].length + seqs[s].draft); b++) begin
        if (!table_entry.exists(entry_key(s, b))) begin
          fail($sformatf("%s: seq %0d block %0d has no entry", step, s, b));
        end else begin
          references[table_entry[entry_key(s, b)]]++;
        end
      end
      check_rows(s, seqs[s].length);
    end
    for (int p = 0; p < PoolPages; p++) begin
      int expected = references.exists(p) ? references[p] : 0;
      if (page_count[p] != expected) begin
        fail($sformatf(
             "%s: page %0d count %0d, referenced %0d times", step, p, page_count[p], expected));
      end
    end
    for (int t = 0; t < NUM_TENANTS; t++) held[t] = 0;
    for (int p = 0; p < PoolPages; p++) if (page_count[p] > 0) held[page_owner[p]]++;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      if (reserved[t] != 0) begin
        fail($sformatf("%s: tenant %0d keeps %0d reserved", step, t, reserved[t]));
      end
      if (used[t] != held[t] + reserved[t]) begin
        fail($sformatf("%s: tenant %0d charged %0d, holds %0d", step, t, used[t], held[t]));
      end
    end
    $display("%s: %s, %0d beats compared", (errors == errors_before) ? "PASS" : "FAIL", step,
             checks);
  endfunction

  // Commands with their expected outcome
  task automatic finish_append(int seq);
    done_t outcome;
    int tokens = append_tokens[seq];
    status_e expected = append_expected[seq];
    wait_done(outcome);
    $display("APPEND of %0d tokens on seq %0d: %s after %0d cycles", tokens, seq,
             outcome.status.name(), cycle - append_start[seq]);
    if (outcome.status != expected || outcome.opcode != OP_APPEND || outcome.seq != seq_t'(seq) ||
        outcome.tenant != tenant_t'(seqs[seq].tenant)) begin
      fail($sformatf(
           "APPEND seq %0d tok %0d: status %s, expected %s",
           seq,
           tokens,
           outcome.status.name(),
           expected.name()
           ));
    end
    if (expected == ST_OK) begin
      model_rows(seq, seqs[seq].length, tokens, append_key[seq], append_key[seq] + ValueOffset);
      seqs[seq].length += tokens;
    end
    if (outcome.length != len_t'(seqs[seq].length)) begin
      fail($sformatf(
           "APPEND seq %0d: length %0d, expected %0d", seq, outcome.length, seqs[seq].length));
    end
    wait_unlock(seq);
    seqs[seq].lock = LOCK_IDLE;
  endtask

  function automatic void start_append(int seq, int tokens, status_e expected);
    append_key[seq] = key_base(seq) + 40'h2_0000 + addr_t'(seqs[seq].length * ROW_BYTES) + 40'h300;
    append_tokens[seq] = tokens;
    append_expected[seq] = expected;
    append_start[seq] = cycle;
    present_cmd(OP_APPEND, seq, tokens, append_key[seq], '0);
  endfunction

  task automatic do_accept(int seq, logic [63:0] path, status_e expected);
    done_t outcome;
    int accepted = 0;
    present_cmd(OP_ACCEPT, seq, 0, '0, path);
    await_cmd();
    wait_done(outcome);
    if (outcome.status != expected || outcome.opcode != OP_ACCEPT) begin
      fail($sformatf(
           "ACCEPT seq %0d: status %s, expected %s", seq, outcome.status.name(), expected.name()));
    end
    if (expected == ST_OK) begin
      int length = seqs[seq].length;
      for (int n = 0; n < 64; n++) begin
        if (path[n]) begin
          source_key[row_key(seq, length+accepted)]   = source_key[row_key(seq, length+n)];
          source_value[row_key(seq, length+accepted)] = source_value[row_key(seq, length+n)];
          accepted++;
        end
      end
      seqs[seq].length += accepted;
      seqs[seq].draft = 0;
    end
    if (outcome.length != len_t'(seqs[seq].length)) begin
      fail($sformatf(
           "ACCEPT seq %0d: length %0d, expected %0d", seq, outcome.length, seqs[seq].length));
    end
    wait_unlock(seq);
    seqs[seq].lock = LOCK_IDLE;
  endtask

  // Draft rows as the scheduler requests them
  task automatic do_tree(int seq, int nodes, status_e reserve_expected, status_e write_expected,
                         bit timed);
    scratch_req_t request;
    status_e status;
    longint start;
    int reserve_cycles;
    request = scratch_of(seq, nodes);
    seqs[seq].lock = LOCK_BUSY;
    table_view[seq].lock = LOCK_BUSY;
    scratch <= request;
    scratch_valid <= 1'b1;
    @(posedge clk_i);
    while (!scratch_ready) @(posedge clk_i);
    scratch_valid <= 1'b0;
    start = cycle;
    wait_event(seq, SCRATCH_RESERVED, status);
    reserve_cycles = int'(cycle - start);
    if (timed) begin
      $display("draft-row reservation beside a long APPEND took %0d cycles", reserve_cycles);
      if (reserve_cycles > reserve_cycles_max) reserve_cycles_max = reserve_cycles;
    end
    if (timed && reserve_cycles > ReserveLatencyLimit) begin
      fail($sformatf("TREE seq %0d: reservation took %0d cycles", seq, reserve_cycles));
    end
    if (status != reserve_expected) begin
      fail($sformatf(
           "TREE seq %0d: reservation %s, expected %s", seq, status.name(), reserve_expected.name()
           ));
    end
    if (status != ST_OK) return;
    seqs[seq].draft = nodes;
    wait_event(seq, SCRATCH_WRITTEN, status);
    if (status != write_expected) begin
      fail($sformatf(
           "TREE seq %0d: draft rows %s, expected %s", seq, status.name(), write_expected.name()));
    end
    model_rows(seq, seqs[seq].length, nodes, request.key_addr, request.value_addr);
    if (status == ST_OK) check_rows(seq, seqs[seq].length + nodes);
  endtask

  task automatic do_release(int seq);
    scratch_req_t request;
    status_e status;
    request = scratch_of(seq, seqs[seq].draft);
    request.entry.draft = '0;
    release_req   <= request;
    release_valid <= 1'b1;
    @(posedge clk_i);
    while (!release_ready) @(posedge clk_i);
    release_valid <= 1'b0;
    wait_event(seq, SCRATCH_RELEASED, status);
    if (status != ST_OK) fail($sformatf("release of seq %0d: %s", seq, status.name()));
    seqs[seq].draft = 0;
  endtask

  task automatic do_reset(int seq, int tokens);
    @(negedge clk_i);
    rst_ni = 1'b0;
    cmd_valid <= 1'b0;
    scratch_valid <= 1'b0;
    release_valid <= 1'b0;
    wait_cycles(4);
    reset_model();
    $display("reset in the middle of an APPEND at cycle %0d", cycle);
    new_seq(seq, Tenant);
    start_append(seq, tokens, ST_OK);
    @(negedge clk_i);
    rst_ni = 1'b1;
    await_cmd();
  endtask

  task automatic set_memory(int setting);
    if (setting == 2) begin
      u_mem.set_read_latency(500, 500);
      u_mem.set_write_latency(500, 500);
      u_mem.set_r_stall(0);
      u_mem.set_backpressure(0, 0, 0);
      u_mem.set_ordering(1'b0, 1'b0);
      ready_pct   = 100;
      max_latency = 1;
      $display("tb_kv_write: memory latency of 500 cycles");
    end else if (setting == 1) begin
      u_mem.set_read_latency(50, 300);
      u_mem.set_write_latency(20, 200);
      u_mem.set_r_stall(10);
      u_mem.set_backpressure(20, 20, 20);
      u_mem.set_ordering(1'b1, 1'b1);
      ready_pct   = 70;
      max_latency = 6;
      $display("tb_kv_write: slow memory, back-pressure and random port latency");
    end else begin
      u_mem.set_read_latency(20, 20);
      u_mem.set_write_latency(10, 10);
      u_mem.set_r_stall(0);
      u_mem.set_backpressure(0, 0, 0);
      u_mem.set_ordering(1'b0, 1'b0);
      ready_pct   = 100;
      max_latency = 1;
    end
  endtask

  task automatic run_step(step_t step);
    int total;
    unique case (step.kind)
      STEP_NEW: new_seq(step.seq, step.value);
      STEP_FORK: fork_seq(step.seq, step.value);
      STEP_APPEND: begin
        start_append(step.seq, step.value, step.first);
        await_cmd();
        finish_append(step.seq);
      end
      STEP_APPEND_START: begin
        start_append(step.seq, step.value, step.first);
        await_cmd();
      end
      STEP_APPEND_FINISH: finish_append(step.seq);
      STEP_ACCEPT: do_accept(step.seq, step.path, step.first);
      STEP_TREE, STEP_TREE_TIMED: begin
        do_tree(step.seq, step.value, step.first, step.second, step.kind == STEP_TREE_TIMED);
      end
      STEP_RELEASE: do_release(step.seq);
      STEP_END_TREE: begin
        seqs[step.seq].lock = LOCK_IDLE;
        table_view[step.seq].lock = LOCK_IDLE;
      end
      STEP_CHECK: begin
        wait_cycles(20);
        check_state(step.label);
      end
      STEP_WAIT: wait_cycles(step.value);
      STEP_LIMIT: begin
        limit[seqs[step.seq].tenant] = (step.value != 0) ? used[seqs[step.seq].tenant] + step.value
                                                         : PoolPages;
      end
      STEP_FILL_POOL: begin
        used[NUM_TENANTS-1] = 0;
        total = 0;
        for (int t = 0; t < NUM_TENANTS; t++) total += used[t];
        if (step.value != 0) used[NUM_TENANTS-1] = PoolPages - total - step.value;
      end
      STEP_SOURCE_ERROR: begin
        addr_t key = key_base(
            step.seq
        ) + 40'h2_0000 + addr_t'(seqs[step.seq].length * ROW_BYTES) + 40'h300;
        u_mem.add_error_range(key + addr_t'(step.value * ROW_BYTES),
                              key + addr_t'((step.value + 1) * ROW_BYTES) - 1, AXI_RESP_SLVERR,
                              1'b1, 1'b0);
      end
      STEP_WRITE_ERROR: begin
        u_mem.add_error_range(PoolBase, PoolBase + PoolPages * PAGE_BYTES - 1, AXI_RESP_DECERR,
                              1'b0, 1'b1);
      end
      STEP_PAGE_ERROR: begin
        addr_t page_base = PoolBase + addr_t'(table_entry[entry_key(
            step.seq, step.value
        )]) * PAGE_BYTES;
        u_mem.add_error_range(page_base, page_base + PAGE_BYTES - 1, AXI_RESP_SLVERR, 1'b1, 1'b0);
      end
      STEP_TABLE_ERROR: bt_error_entry[entry_key(step.seq, step.value)] = 1'b1;
      STEP_NEW_BLOCK_ERROR: begin
        bt_error_entry[entry_key(step.seq, blocks_of(seqs[step.seq].length)+step.value)] = 1'b1;
      end
      STEP_NEW_BLOCK_READ_ERROR: begin
        bt_read_error_entry[entry_key(step.seq, blocks_of(seqs[step.seq].length)+step.value)] =
            1'b1;
      end
      STEP_CLEAR_ERRORS: begin
        u_mem.clear_errors();
        bt_error_entry.delete();
        bt_read_error_entry.delete();
      end
      STEP_COPY_KEPT: begin
        int block = seqs[step.seq].length / PAGE_TOKENS;
        if (table_entry[entry_key(
                step.seq, block
            )] == table_entry[entry_key(
                step.value, block
            )]) begin
          fail("the committed copy-on-write page was rolled back");
        end
      end
      STEP_SHARED_KEPT: begin
        int block = seqs[step.seq].length / PAGE_TOKENS;
        if (table_entry[entry_key(
                step.seq, block
            )] != table_entry[entry_key(
                step.value, block
            )]) begin
          fail("a failed TREE switched to a copy of its shared page");
        end
      end
      STEP_JOB_ABORT: scratch_abort[seqs[step.seq].tenant] <= (step.value != 0);
      STEP_RESET: do_reset(step.seq, step.value);
      STEP_MEMORY: set_memory(step.value);
      default: fail("unknown step");
    endcase
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_kv_write: seed %0d", seed);
    cmd_valid = 1'b0;
    cmd = '0;
    scratch_valid = 1'b0;
    scratch = '0;
    scratch_abort = '0;
    release_valid = 1'b0;
    release_req = '0;
    reset_model();
    rst_ni = 1'b0;
    #1;
    add(STEP_MEMORY, 0, 0);
    script_appends(1);
    script_cow(10);
    script_chain(20);
    script_refusals(30);
    script_errors(40);
    script_concurrent(50);
    add(STEP_MEMORY, 0, 1);
    script_appends(60);
    script_cow(70);
    script_chain(80);
    script_errors(90);
    script_concurrent(100);
    script_undo_reads(130);
    script_back_to_back(140);
    add(STEP_MEMORY, 0, 2);
    add(STEP_NEW, 120, Tenant);
    add(STEP_APPEND, 120, 300);
    check("APPEND of 300 tokens at a memory latency of 500 cycles");
    script_reset(110);

    wait_cycles(5);
    @(negedge clk_i);
    rst_ni = 1'b1;
    wait_cycles(2);
    foreach (script[i]) run_step(script[i]);

    wait_cycles(50);
    $display("longest draft-row reservation beside an APPEND: %0d cycles", reserve_cycles_max);
    $display("%0d completions held for %0d cycles", held_completions, HoldCycles);
    if (held_completions == 0) fail("no completion was held");
    if (u_mem.protocol_errors != 0) fail($sformatf("%0d AXI rule breaches", u_mem.protocol_errors));
    if (done_queue.size() != 0 || event_queue.size() != 0) fail("unexpected outcomes left over");
    if (errors == 0) begin
      $display("PASS: tb_kv_write seed %0d, %0d beats compared, %0d cycles", seed, checks, cycle);
    end else begin
      $fatal(1, "FAIL: tb_kv_write seed %0d, %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
