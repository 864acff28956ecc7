// KV fetch testbench

module tb_kv_fetch;
  import yr_pkg::*;
  import yr_tb_pkg::*;

  localparam int unsigned CLIENTS = NUM_RD_CLIENTS;
  localparam int STREAM = int'(RD_STREAM);
  localparam int DESC = int'(RD_DESC);
  localparam int unsigned CLIENT_PAGE = 4096;
  localparam access_sel_t StreamSel = '{kind: ACCESS_OPERAND, urgent: 1'b0};
  localparam int unsigned STALL_LIMIT = 20000;
  localparam int unsigned ROW_BEATS = ROW_BYTES / BEAT_BYTES;
  localparam int unsigned PAIR_TOKENS = MAX_BURST_BEATS / ROW_BEATS;
  localparam int unsigned WORD_BYTES = ROB_BEATS_PER_WORD * BEAT_BYTES;
  localparam int unsigned CHUNK_WORDS = 8;
  localparam addr_t STREAM_FLOOR = 40'h40_0000_0000;
  localparam addr_t POOL_FLOOR = 40'h40_0000_0000;
  localparam addr_t TREE_KEY_FLOOR = 40'h60_0000_0000;
  localparam addr_t TREE_VALUE_FLOOR = 40'h70_0000_0000;

  // Page as the model resolves it
  typedef struct {
    page_req_t req;
    page_t phys;
    logic table_err;
    tenant_t owner;
  } page_entry_t;

  typedef struct {
    page_entry_t entry;
    longint unsigned due;
  } pending_t;

  typedef struct {
    addr_t addr;
    int unsigned beats;
    bit last;
    bit is_v;
    int unsigned ticket;
  } word_exp_t;

  typedef struct {
    addr_t addr;
    int unsigned beats;
    access_sel_t sel;
  } burst_t;

  logic clk_i;
  logic rst_ni = 1'b1;

  // Inputs of the unit, applied after each edge
  addr_t pool_base;
  logic page_valid;
  page_req_t page;
  logic hold;
  logic ticket_ready;
  logic word_ready;
  logic bt_req_ready;
  logic bt_rsp_valid;
  bt_rsp_t bt_rsp;
  logic cnt_ready;
  logic cnt_rsp_valid;
  count_rsp_t cnt_rsp;
  logic [CLIENTS-1:0] rd_req_valid;
  rd_req_t [CLIENTS-1:0] rd_req;
  logic [CLIENTS-1:0] rd_word_ready;

  addr_t pool_base_next;
  logic page_valid_next;
  page_req_t page_next;
  logic hold_next;
  logic ticket_ready_next;
  logic word_ready_next;
  logic bt_req_ready_next;
  logic bt_rsp_valid_next;
  bt_rsp_t bt_rsp_next;
  logic cnt_ready_next;
  logic cnt_rsp_valid_next;
  count_rsp_t cnt_rsp_next;
  logic [CLIENTS-1:0] rd_req_valid_next;
  rd_req_t [CLIENTS-1:0] rd_req_next;
  access_sel_t [CLIENTS-1:0] rd_req_sel;
  access_sel_t [CLIENTS-1:0] rd_req_sel_next;
  axi_attr_cfg_t attr_cfg;
  axi_attr_cfg_t attr_cfg_next;
  logic [CLIENTS-1:0] rd_word_ready_next;

  // Outputs of the unit
  logic page_ready;
  logic page_fail_valid;
  page_fail_t page_fail;
  logic [$clog2(NUM_RD_TAGS+1)-1:0] stream_tags;
  logic ticket_valid;
  ticket_t ticket;
  logic word_valid;
  rd_word_t word;
  logic word_is_v;
  logic bt_req_valid;
  bt_req_t bt_req;
  logic bt_rsp_ready;
  logic cnt_valid;
  count_req_t cnt_req;
  logic cnt_rsp_ready;
  logic [CLIENTS-1:0] rd_req_ready;
  rd_word_t rd_word;
  logic [CLIENTS-1:0] rd_word_valid;

  logic arvalid;
  logic arready;
  logic [AXI_RID_W-1:0] arid;
  addr_t araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  bit ar_shown;
  axi_attr_t ar_attr;
  int unsigned attr_timer;
  longint unsigned attrs_checked;
  int unsigned seen_attr_change;
  logic [AXI_PROT_W-1:0] arprot;
  logic [AXI_CACHE_W-1:0] arcache;
  logic [AXI_QOS_W-1:0] arqos;
  logic rvalid;
  logic rready;
  logic [AXI_RID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  yr_kv_fetch u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pool_base_i      (pool_base),
      .attr_cfg_i       (attr_cfg),
      .page_valid_i     (page_valid),
      .page_i           (page),
      .page_ready_o     (page_ready),
      .page_fail_valid_o(page_fail_valid),
      .page_fail_o      (page_fail),
      .hold_i           (hold),
      .loading_i        ('0),
      .stream_tags_o    (stream_tags),
      .ticket_valid_o   (ticket_valid),
      .ticket_o         (ticket),
      .ticket_ready_i   (ticket_ready),
      .word_valid_o     (word_valid),
      .word_o           (word),
      .word_is_v_o      (word_is_v),
      .word_ready_i     (word_ready),
      .bt_req_valid_o   (bt_req_valid),
      .bt_req_o         (bt_req),
      .bt_req_ready_i   (bt_req_ready),
      .bt_rsp_valid_i   (bt_rsp_valid),
      .bt_rsp_i         (bt_rsp),
      .bt_rsp_ready_o   (bt_rsp_ready),
      .cnt_valid_o      (cnt_valid),
      .cnt_req_o        (cnt_req),
      .cnt_ready_i      (cnt_ready),
      .cnt_rsp_valid_i  (cnt_rsp_valid),
      .cnt_rsp_i        (cnt_rsp),
      .cnt_rsp_ready_o  (cnt_rsp_ready),
      .rd_req_valid_i   (rd_req_valid),
      .rd_req_i         (rd_req),
      .rd_req_sel_i     (rd_req_sel),
      .rd_req_ready_o   (rd_req_ready),
      .rd_word_o        (rd_word),
      .rd_word_valid_o  (rd_word_valid),
      .rd_word_ready_i  (rd_word_ready),
      .m_axi_arvalid_o  (arvalid),
      .m_axi_arready_i  (arready),
      .m_axi_arid_o     (arid),
      .m_axi_araddr_o   (araddr),
      .m_axi_arlen_o    (arlen),
      .m_axi_arsize_o   (arsize),
      .m_axi_arburst_o  (arburst),
      .m_axi_arprot_o   (arprot),
      .m_axi_arcache_o  (arcache),
      .m_axi_arqos_o    (arqos),
      .m_axi_rvalid_i   (rvalid),
      .m_axi_rready_o   (rready),
      .m_axi_rid_i      (rid),
      .m_axi_rdata_i    (rdata),
      .m_axi_rresp_i    (rresp),
      .m_axi_rlast_i    (rlast)
  );

  yr_axi_rom #(
      .ARID_W(AXI_RID_W)
  ) u_rom (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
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

  // Test state
  int unsigned seed;
  int unsigned errors;
  longint unsigned cycle;
  longint unsigned last_progress;

  // Traffic settings of the current phase
  int unsigned pages_left;
  int unsigned page_pct;
  int unsigned tree_pct;
  int unsigned full_pct;
  int unsigned table_err_pct;
  int unsigned foreign_pct;
  int unsigned word_err_pct;
  int unsigned bt_ready_pct;
  int unsigned bt_rsp_pct;
  int unsigned bt_latency_max;
  int unsigned cnt_ready_pct;
  int unsigned cnt_refuse_pct;
  int unsigned cnt_stretch_max;
  int unsigned cnt_rsp_pct;
  int unsigned cnt_latency_max;
  int unsigned ticket_pct;
  int unsigned ticket_stretch_max;
  int unsigned word_pct;
  bit words_after_ticket;
  int unsigned requests_left[CLIENTS];
  int unsigned client_valid_pct;
  int unsigned client_ready_pct;
  bit hold_toggle;

  // Model of the unit
  page_entry_t table_wait[$];
  pending_t table_pending[$];
  page_entry_t owner_wait[$];
  pending_t owner_pending[$];
  page_fail_t fails_expected[$];
  ticket_t tickets_expected[$];
  burst_t stream_bursts[$];
  word_exp_t stream_words[$];
  int unsigned tickets_resolved;
  int unsigned tickets_taken;
  int unsigned stream_open;
  bit error_beat[addr_t];
  page_t table_map[logic [SEQ_W+BLOCK_W-1:0]];
  bit phys_used[page_t];
  int unsigned tree_area;

  // Other read clients
  burst_t client_bursts[CLIENTS][$];
  word_exp_t client_words[CLIENTS][$];
  int unsigned client_page[CLIENTS];

  // Handshake state of the previous cycle
  logic bt_req_waiting;
  bt_req_t bt_req_prev;
  logic cnt_waiting;
  count_req_t cnt_req_prev;
  logic ticket_waiting;
  ticket_t ticket_prev;
  logic word_waiting;
  rd_word_t word_prev;
  logic word_is_v_prev;
  bit cnt_refusing;
  int unsigned cnt_timer;
  bit ticket_refusing;
  int unsigned ticket_timer;
  int unsigned hold_timer;

  // Scenarios every run must reach
  int unsigned seen_table_err;
  int unsigned seen_foreign;
  int unsigned seen_owner_ok;
  int unsigned seen_tree;
  int unsigned seen_short_pair;
  int unsigned seen_cnt_refused;
  int unsigned seen_bt_refused;
  int unsigned seen_ticket_stall;
  int unsigned seen_tickets_full;
  int unsigned seen_pages_full;
  int unsigned seen_page_wait;
  int unsigned seen_word_err;
  int unsigned seen_tags_max;
  int unsigned seen_client_words;
  int unsigned desc_left;
  int unsigned desc_wait;
  int unsigned desc_wait_max;
  int unsigned seen_desc_crowded;
  int unsigned desc_stream_most;
  longint unsigned words_checked;
  longint unsigned pages_checked;

  function automatic int unsigned pick(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  // Mark a run of beats as failing in the memory and in the model
  function automatic void plant_error(addr_t base, int unsigned beats);
    int unsigned first = pick(0, beats - 1);
    int unsigned last = pick(first, beats - 1);
    addr_t lo = base + addr_t'(first * BEAT_BYTES);
    addr_t hi = base + addr_t'(last * BEAT_BYTES);
    u_rom.u_mem.add_error_range(lo, hi + addr_t'(BEAT_BYTES - 1),
                                chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR, 1'b1, 1'b0);
    for (int unsigned b = first; b <= last; b++) error_beat[base+addr_t'(b*BEAT_BYTES)] = 1'b1;
  endfunction

  // Draw the next stream page and the answers the table and the owner check will give
  function automatic void next_page();
    page_req_t req = '0;
    bit tree = chance(tree_pct);
    int unsigned tokens = chance(full_pct) ? PAGE_TOKENS : pick(1, PAGE_TOKENS);
    req.ctx = ctx_t'(pick(0, NUM_CONTEXTS - 1));
    req.tenant = tenant_t'(pick(0, NUM_TENANTS - 1));
    req.seq = seq_t'(pick(0, NUM_SEQS - 1));
    req.slot = slot_t'(pick(0, MAX_TABLE_SLOTS - 1));
    req.tree = tree;
    req.tokens = 5'(tokens);
    req.rows_m1 = ROW_W'(pick(0, MAX_ROWS - 1));
    req.first = chance(20);
    req.last = tree && chance(30);
    if (tree) begin
      req.block = '0;
      req.key_addr = TREE_KEY_FLOOR + (addr_t'(tree_area) << 12);
      req.value_addr = TREE_VALUE_FLOOR + (addr_t'(tree_area) << 12);
      tree_area += pick(1, 64);
      req.node_base = NODE_W'(16 * pick(0, 3));
    end else begin
      req.block = block_t'(pick(0, MAX_SEQ_PAGES - 1));
    end
    page_next = req;
    page_valid_next = 1'b1;
  endfunction

  function automatic page_entry_t resolve_answers(page_req_t req);
    page_entry_t entry;
    logic [SEQ_W+BLOCK_W-1:0] key = {req.seq, req.block};
    entry.req = req;
    // Keep physical pages distinct, so that a planted error names one page
    if (!table_map.exists(key)) begin
      page_t phys;
      do phys = page_t'(pick(0, NUM_PAGES - 1)); while (phys_used.exists(phys));
      phys_used[phys] = 1'b1;
      table_map[key] = phys;
    end
    entry.phys = table_map[key];
    entry.table_err = chance(table_err_pct);
    entry.owner = req.tenant;
    if (chance(foreign_pct)) begin
      entry.owner = tenant_t'(req.tenant + tenant_t'(pick(1, NUM_TENANTS - 1)));
    end
    return entry;
  endfunction

  // Expect the ticket, the K and V bursts of up to eight rows and the words in pair order
  function automatic void expect_page(page_entry_t entry);
    ticket_t t;
    addr_t key_base;
    addr_t value_base;
    int unsigned tokens = int'(entry.req.tokens);
    t.ctx = entry.req.ctx;
    t.tenant = entry.req.tenant;
    t.rows_m1 = entry.req.rows_m1;
    t.tokens = entry.req.tokens;
    t.tree = entry.req.tree;
    t.node_base = entry.req.node_base;
    t.first = entry.req.first;
    t.last = entry.req.last;
    tickets_expected.push_back(t);
    if (entry.req.tree) begin
      key_base = entry.req.key_addr;
      value_base = entry.req.value_addr;
    end else begin
      key_base = pool_base + addr_t'(entry.phys) * addr_t'(PAGE_BYTES);
      value_base = key_base + addr_t'(KV_HALF_BYTES);
    end
    if (chance(word_err_pct)) plant_error(chance(50) ? key_base : value_base, tokens * ROW_BEATS);
    for (int unsigned row = 0; row < tokens; row += PAIR_TOKENS) begin
      int unsigned rows = (tokens - row < PAIR_TOKENS) ? tokens - row : PAIR_TOKENS;
      int unsigned words = rows * ROW_BYTES / WORD_BYTES;
      addr_t key_addr = key_base + addr_t'(row * ROW_BYTES);
      addr_t value_addr = value_base + addr_t'(row * ROW_BYTES);
      if (rows < PAIR_TOKENS) seen_short_pair++;
      stream_bursts.push_back('{addr: key_addr, beats: rows * ROW_BEATS, sel: StreamSel});
      stream_bursts.push_back('{addr: value_addr, beats: rows * ROW_BEATS, sel: StreamSel});
      for (int unsigned chunk = 0; chunk < words; chunk += CHUNK_WORDS) begin
        for (int is_v = 0; is_v < 2; is_v++) begin
          for (int unsigned w = chunk; w < words && w < chunk + CHUNK_WORDS; w++) begin
            word_exp_t exp;
            exp.addr = (is_v ? value_addr : key_addr) + addr_t'(w * WORD_BYTES);
            exp.beats = ROB_BEATS_PER_WORD;
            exp.last = w == words - 1;
            exp.is_v = is_v != 0;
            exp.ticket = tickets_resolved;
            stream_words.push_back(exp);
          end
        end
      end
    end
    tickets_resolved++;
  endfunction

  function automatic void accept_page();
    page_entry_t entry = resolve_answers(page);
    if (page.tree) begin
      seen_tree++;
      expect_page(entry);
    end else begin
      table_wait.push_back(entry);
    end
    page_valid_next = 1'b0;
    last_progress = cycle;
  endfunction

  // Table port: check each request against the oldest page waiting for one
  function automatic void check_table();
    if (bt_req_waiting && (bt_req_valid !== 1'b1 || bt_req !== bt_req_prev)) begin
      fail("table request withdrawn or changed before it was taken");
    end
    if (bt_req_valid && !bt_req_ready) seen_bt_refused++;
    if (bt_req_valid && bt_req_ready) begin
      if (table_wait.size() == 0) begin
        fail($sformatf("table request for seq %0d block %0d with no page waiting", bt_req.seq,
                       bt_req.block));
      end else begin
        page_entry_t entry = table_wait.pop_front();
        if (bt_req.write !== 1'b0 || bt_req.no_fill !== 1'b0 || bt_req.seq !== entry.req.seq ||
            bt_req.slot !== entry.req.slot || bt_req.block !== entry.req.block) begin
          fail($sformatf("table request write %0b no_fill %0b seq %0d slot %0d block %0d%s",
                         bt_req.write, bt_req.no_fill, bt_req.seq, bt_req.slot, bt_req.block,
                         $sformatf(", expected a read of seq %0d slot %0d block %0d",
                                   entry.req.seq, entry.req.slot, entry.req.block)));
        end
        table_pending.push_back('{entry: entry, due: cycle + 64'(pick(1, bt_latency_max))});
      end
      last_progress = cycle;
    end
    bt_req_waiting = bt_req_valid && !bt_req_ready;
    bt_req_prev = bt_req;

    // Answer in order, holding each answer until it is taken
    if (bt_rsp_valid && bt_rsp_ready) begin
      pending_t done = table_pending.pop_front();
      if (done.entry.table_err) begin
        seen_table_err++;
        fails_expected.push_back('{ctx: done.entry.req.ctx, status: ST_AXI_ERROR});
      end else begin
        owner_wait.push_back(done.entry);
      end
      bt_rsp_valid_next = 1'b0;
      last_progress = cycle;
    end
    if (!bt_rsp_valid_next && table_pending.size() != 0 && table_pending[0].due <= cycle &&
        chance(bt_rsp_pct)) begin
      bt_rsp_valid_next = 1'b1;
      bt_rsp_next.err = table_pending[0].entry.table_err;
      bt_rsp_next.page = table_pending[0].entry.table_err ? page_t'($urandom) :
          table_pending[0].entry.phys;
    end
    bt_req_ready_next = chance(bt_ready_pct);
  endfunction

  // Count port: owner reads only, refused for stretches of cycles
  function automatic void check_owner();
    if (cnt_waiting && (cnt_valid !== 1'b1 || cnt_req !== cnt_req_prev)) begin
      fail("owner read withdrawn or changed before the count port took it");
    end
    if (cnt_valid && !cnt_ready) seen_cnt_refused++;
    if (cnt_valid && cnt_ready) begin
      if (owner_wait.size() == 0) begin
        fail($sformatf("owner read of page %0d with no page waiting", cnt_req.page));
      end else begin
        page_entry_t entry = owner_wait.pop_front();
        if (cnt_req.op !== CNT_READ || cnt_req.page !== entry.phys) begin
          fail($sformatf("count request op %0d page %0d, expected a read of page %0d",
                         cnt_req.op, cnt_req.page, entry.phys));
        end
        owner_pending.push_back('{entry: entry, due: cycle + 64'(pick(1, cnt_latency_max))});
      end
      last_progress = cycle;
    end
    cnt_waiting  = cnt_valid && !cnt_ready;
    cnt_req_prev = cnt_req;

    if (cnt_rsp_valid && cnt_rsp_ready) begin
      pending_t done = owner_pending.pop_front();
      if (done.entry.owner != done.entry.req.tenant) begin
        seen_foreign++;
        fails_expected.push_back('{ctx: done.entry.req.ctx, status: ST_FOREIGN_SEQUENCE});
      end else begin
        seen_owner_ok++;
        expect_page(done.entry);
      end
      cnt_rsp_valid_next = 1'b0;
      last_progress = cycle;
    end
    if (!cnt_rsp_valid_next && owner_pending.size() != 0 && owner_pending[0].due <= cycle &&
        chance(cnt_rsp_pct)) begin
      cnt_rsp_valid_next = 1'b1;
      cnt_rsp_next = '0;
      cnt_rsp_next.page = owner_pending[0].entry.phys;
      cnt_rsp_next.owner = owner_pending[0].entry.owner;
      cnt_rsp_next.count = count_t'(pick(1, 255));
      cnt_rsp_next.overflow = chance(10);
      cnt_rsp_next.deferred = chance(10);
    end

    // Refuse for stretches, then accept at random
    if (cnt_timer == 0) begin
      cnt_refusing = chance(cnt_refuse_pct);
      cnt_timer = pick(1, cnt_stretch_max);
    end else begin
      cnt_timer--;
    end
    cnt_ready_next = !cnt_refusing && chance(cnt_ready_pct);
  endfunction

  function automatic void check_fail();
    page_fail_t exp;
    if (!page_fail_valid) return;
    if (fails_expected.size() == 0) begin
      fail($sformatf("page refused for context %0d with status %0d, no refusal due",
                     page_fail.ctx, page_fail.status));
      return;
    end
    exp = fails_expected.pop_front();
    if (page_fail !== exp) begin
      fail($sformatf("page refused for context %0d with status %0d, expected %0d and %0d",
                     page_fail.ctx, page_fail.status, exp.ctx, exp.status));
    end
    pages_checked++;
    last_progress = cycle;
  endfunction

  function automatic void check_ticket();
    if (ticket_waiting && (ticket_valid !== 1'b1 || ticket !== ticket_prev)) begin
      fail("ticket withdrawn or changed before it was taken");
    end
    if (ticket_valid && !ticket_ready) seen_ticket_stall++;
    if (ticket_valid && ticket_ready) begin
      if (tickets_expected.size() == 0) begin
        fail("ticket with no page resolved");
      end else begin
        ticket_t exp = tickets_expected.pop_front();
        if (ticket !== exp) begin
          fail($sformatf("ticket %0d is %p, expected %p", tickets_taken, ticket, exp));
        end
      end
      tickets_taken++;
      pages_checked++;
      last_progress = cycle;
    end
    ticket_waiting = ticket_valid && !ticket_ready;
    ticket_prev = ticket;

    // Hold tickets back now and then for long enough to fill the ticket queue
    if (ticket_timer == 0) begin
      ticket_refusing = ticket_stretch_max != 0 && chance(20);
      ticket_timer = ticket_refusing ? pick(1, ticket_stretch_max) : pick(1, 400);
    end else begin
      ticket_timer--;
    end
    ticket_ready_next = !ticket_refusing && chance(ticket_pct);
  endfunction

  // Check a delivered word against the memory and the error map
  function automatic void check_data(string who, word_exp_t exp, rd_word_t got);
    bit err = 1'b0;
    for (int unsigned b = 0; b < exp.beats; b++) begin
      addr_t addr = exp.addr + addr_t'(b * BEAT_BYTES);
      if (got.data[b*AXI_DATA_W+:AXI_DATA_W] !== u_rom.u_mem.peek(addr)) begin
        fail($sformatf("%s word at 0x%0h beat %0d: data mismatch", who, exp.addr, b));
      end
      if (error_beat.exists(addr)) err = 1'b1;
    end
    if (err) seen_word_err++;
    if (got.beats_m1 !== 2'(exp.beats - 1)) begin
      fail($sformatf("%s word at 0x%0h: %0d beats, expected %0d", who, exp.addr,
                     int'(got.beats_m1) + 1, exp.beats));
    end
    if (got.last !== exp.last) begin
      fail($sformatf("%s word at 0x%0h: last %0b, expected %0b", who, exp.addr, got.last, exp.last
           ));
    end
    if (got.err !== err) begin
      fail($sformatf("%s word at 0x%0h: err %0b, expected %0b", who, exp.addr, got.err, err));
    end
    words_checked++;
  endfunction

  function automatic void check_stream_word();
    if (word_waiting && (word_valid !== 1'b1 || word !== word_prev || word_is_v !== word_is_v_prev))
    begin
      fail("stream word withdrawn or changed before it was taken");
    end
    if (word_valid && word_ready) begin
      if (stream_words.size() == 0) begin
        fail("stream word with no page resolved");
      end else begin
        word_exp_t exp = stream_words.pop_front();
        check_data("stream", exp, word);
        if (word_is_v !== exp.is_v) begin
          fail($sformatf("stream word at 0x%0h: is_v %0b, expected %0b", exp.addr, word_is_v,
                         exp.is_v));
        end
        if (exp.last) stream_open--;
      end
      last_progress = cycle;
    end
    word_waiting = word_valid && !word_ready;
    word_prev = word;
    word_is_v_prev = word_is_v;

    // Take a page's words only once its ticket is in, as the arrays do, in most phases
    word_ready_next = chance(word_pct);
    if (words_after_ticket && stream_words.size() != 0) begin
      int unsigned taken = tickets_taken + ((ticket_valid && ticket_ready) ? 1 : 0);
      if (stream_words[0].ticket >= taken) word_ready_next = 1'b0;
    end
  endfunction

  // Other read clients, each in a 4 KiB page of its own per burst
  function automatic void next_request(int c);
    int unsigned beats = chance(40) ? MAX_BURST_BEATS : pick(1, MAX_BURST_BEATS);
    int unsigned offset = pick(0, CLIENT_PAGE / BEAT_BYTES - beats);
    addr_t addr = (addr_t'(c) << 34) + (addr_t'(client_page[c]) << 12) +
        addr_t'(offset * BEAT_BYTES);
    client_page[c]++;
    if (chance(word_err_pct)) plant_error(addr, beats);
    requests_left[c]--;
    rd_req_next[c].addr = addr;
    rd_req_next[c].beats_m1 = BEATS_W'(beats - 1);
    rd_req_sel_next[c].kind = access_kind_e'(pick(0, NUM_ACCESS_KINDS - 1));
    rd_req_sel_next[c].urgent = chance(30);
    rd_req_valid_next[c] = 1'b1;
  endfunction

  function automatic void drive_clients();
    // Offer descriptor fetches one at a time in the descriptor phase and time their grants
    if (rd_req_valid[DESC]) begin
      if (rd_req_ready[DESC]) begin
        if (desc_wait > desc_wait_max) desc_wait_max = desc_wait;
        if (u_dut.u_rd_path.u_issue.free_q[RD_DESC_TAG-1:0] == '0) seen_desc_crowded++;
        if (int'(stream_tags) > desc_stream_most) desc_stream_most = int'(stream_tags);
        desc_wait = 0;
      end else begin
        desc_wait++;
      end
    end
    if (desc_left != 0 && !rd_req_valid_next[DESC] && client_words[DESC].size() == 0 &&
        chance(5)) begin
      desc_left--;
      requests_left[DESC]++;
      next_request(DESC);
    end
    if (rd_req_ready[STREAM] !== 1'b0) fail("request ready raised on the unused stream entry");
    if (rd_word_valid[STREAM] !== 1'b0) fail("word valid raised on the unused stream entry");
    for (int c = 0; c < CLIENTS; c++) begin
      if (c == STREAM) continue;
      if (rd_word_valid[c] && rd_word_ready[c]) begin
        if (client_words[c].size() == 0) begin
          fail($sformatf("client %0d got a word it never asked for", c));
        end else begin
          check_data($sformatf("client %0d", c), client_words[c].pop_front(), rd_word);
          seen_client_words++;
        end
        last_progress = cycle;
      end
      if (rd_req_valid[c] && rd_req_ready[c]) begin
        burst_t burst;
        int unsigned beats = int'(rd_req[c].beats_m1) + 1;
        int unsigned words = (beats + ROB_BEATS_PER_WORD - 1) / ROB_BEATS_PER_WORD;
        burst.addr  = rd_req[c].addr;
        burst.beats = beats;
        burst.sel   = rd_req_sel[c];
        client_bursts[c].push_back(burst);
        for (int unsigned w = 0; w < words; w++) begin
          word_exp_t exp;
          exp.addr = burst.addr + addr_t'(w * WORD_BYTES);
          exp.beats = (w == words - 1) ? beats - w * ROB_BEATS_PER_WORD : ROB_BEATS_PER_WORD;
          exp.last = w == words - 1;
          exp.is_v = 1'b0;
          exp.ticket = 0;
          client_words[c].push_back(exp);
        end
        rd_req_valid_next[c] = 1'b0;
        last_progress = cycle;
      end
      if (!rd_req_valid_next[c] && requests_left[c] != 0 && chance(client_valid_pct)) begin
        next_request(c);
      end
      rd_word_ready_next[c] = chance(client_ready_pct);
    end

    // The stream entry is unused, so give it noise
    rd_req_valid_next[STREAM] = chance(50);
    rd_req_next[STREAM] = {$urandom, $urandom};
    rd_req_sel_next[STREAM] = access_sel_t'($urandom);
    rd_word_ready_next[STREAM] = chance(50);
  endfunction

  // Check the attributes of the AR shown, taken from the settings of its first cycle. Stream
  // bursts are operand reads that are never urgent.
  function automatic void watch_attr();
    if (arvalid) begin
      axi_attr_t shown = '{prot: arprot, cache: arcache, qos: arqos};
      if (!ar_shown) begin
        access_sel_t sel = StreamSel;
        if (araddr < STREAM_FLOOR) begin
          int c = int'(araddr >> 34);
          if (c > STREAM && c < CLIENTS && client_bursts[c].size() != 0) begin
            sel = client_bursts[c][0].sel;
          end
        end
        ar_attr = expected_attr(attr_cfg, sel);
      end
      if (shown !== ar_attr) begin
        fail($sformatf(
             "AR at 0x%0h: prot %0h cache %0h qos %0h, expected %0h %0h %0h",
             araddr,
             arprot,
             arcache,
             arqos,
             ar_attr.prot,
             ar_attr.cache,
             ar_attr.qos
             ));
      end
      attrs_checked++;
    end
    ar_shown = arvalid && !arready;

    // Change the settings now and then, and under the first few waiting ARs
    if (attr_timer == 0 || (arvalid && !arready && seen_attr_change < 8)) begin
      for (int k = 0; k < NUM_ACCESS_KINDS; k++) attr_cfg_next.kind[k] = axi_attr_t'($urandom);
      attr_cfg_next.urgent_qos = AXI_QOS_W'($urandom);
      attr_timer = pick(1, 60);
      if (arvalid && !arready) seen_attr_change++;
    end else begin
      attr_timer--;
    end
  endfunction

  // Match every AR to the next burst of its client, the stream by its address range
  function automatic void watch_bus();
    if (!(arvalid && arready)) return;
    if (araddr >= STREAM_FLOOR) begin
      if (stream_bursts.size() == 0) begin
        fail($sformatf("stream AR at 0x%0h with no burst due", araddr));
      end else begin
        burst_t exp = stream_bursts.pop_front();
        if (araddr !== exp.addr || int'(arlen) + 1 != int'(exp.beats)) begin
          fail($sformatf("stream AR at 0x%0h of %0d beats, expected 0x%0h of %0d", araddr,
                         int'(arlen) + 1, exp.addr, exp.beats));
        end
      end
      stream_open++;
      if (int'(stream_tags) < int'(stream_open)) begin
        fail($sformatf("%0d stream bursts open, the unit reports %0d tags", stream_open,
                       stream_tags));
      end
    end else begin
      int c = int'(araddr >> 34);
      if (c <= STREAM || c >= CLIENTS || client_bursts[c].size() == 0) begin
        fail($sformatf("AR at 0x%0h belongs to no client request", araddr));
      end else begin
        burst_t exp = client_bursts[c].pop_front();
        if (araddr !== exp.addr || int'(arlen) + 1 != int'(exp.beats)) begin
          fail($sformatf("client %0d AR at 0x%0h of %0d beats, expected 0x%0h of %0d", c, araddr,
                         int'(arlen) + 1, exp.addr, exp.beats));
        end
      end
    end
  endfunction

  function automatic void check_known();
    if ($isunknown({page_ready, page_fail_valid, ticket_valid, word_valid, bt_req_valid,
                    bt_rsp_ready, cnt_valid, cnt_rsp_ready, rd_req_ready, rd_word_valid, arvalid,
                    stream_tags})) begin
      fail("unknown value on a handshake output");
    end
    if (int'(stream_tags) > int'(STREAM_TAGS_MAX)) begin
      fail($sformatf("stream holds %0d tags", stream_tags));
    end
    if (int'(stream_tags) == int'(STREAM_TAGS_MAX)) seen_tags_max++;
    if (!u_dut.ticket_room) seen_tickets_full++;
    if (!u_dut.resolved_ready) seen_pages_full++;
  endfunction

  task automatic drive();
    check_known();
    watch_attr();
    watch_bus();
    if (page_valid && !page_ready) seen_page_wait++;
    if (page_valid && page_ready) accept_page();
    check_table();
    check_owner();
    check_fail();
    check_ticket();
    check_stream_word();
    drive_clients();
    if (!page_valid_next && pages_left != 0 && chance(page_pct)) begin
      pages_left--;
      next_page();
    end

    if (hold_toggle) begin
      if (hold_timer == 0) begin
        hold_next  = !hold_next;
        hold_timer = pick(20, 800);
      end else begin
        hold_timer--;
      end
    end
  endtask

  task automatic step();
    cycle++;
    if (rst_ni) begin
      drive();
      if (cycle - last_progress > longint'(STALL_LIMIT)) begin
        $fatal(1, "FAIL: no progress for %0d cycles", STALL_LIMIT);
      end
    end
  endtask

  task automatic apply_inputs();
    pool_base     <= pool_base_next;
    page_valid    <= page_valid_next;
    page          <= page_next;
    hold          <= hold_next;
    ticket_ready  <= ticket_ready_next;
    word_ready    <= word_ready_next;
    bt_req_ready  <= bt_req_ready_next;
    bt_rsp_valid  <= bt_rsp_valid_next;
    bt_rsp        <= bt_rsp_next;
    cnt_ready     <= cnt_ready_next;
    cnt_rsp_valid <= cnt_rsp_valid_next;
    cnt_rsp       <= cnt_rsp_next;
    rd_req_valid  <= rd_req_valid_next;
    rd_req        <= rd_req_next;
    rd_req_sel    <= rd_req_sel_next;
    attr_cfg      <= attr_cfg_next;
    rd_word_ready <= rd_word_ready_next;
  endtask

  task automatic next_cycle();
    @(posedge clk_i);
    step();
    apply_inputs();
  endtask

  function automatic bit idle();
    if (pages_left != 0 || page_valid_next) return 1'b0;
    if (table_wait.size() != 0 || table_pending.size() != 0 || owner_wait.size() != 0 ||
        owner_pending.size() != 0 || tickets_expected.size() != 0 || stream_words.size() != 0) begin
      return 1'b0;
    end
    for (int c = 0; c < CLIENTS; c++) begin
      if (c == STREAM) continue;
      if (requests_left[c] != 0 || rd_req_valid_next[c] || client_words[c].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Drain, then check that nothing is left over at the ports
  task automatic wait_idle(string phase);
    while (!idle()) next_cycle();
    repeat (8) next_cycle();
    if (fails_expected.size() != 0) begin
      fail($sformatf("%s: %0d refusals never reported", phase, fails_expected.size()));
    end
    if (stream_bursts.size() != 0) fail($sformatf("%s: %0d stream bursts never issued", phase,
                                                  stream_bursts.size()));
    if (stream_tags != '0) fail($sformatf("%s: stream still holds %0d tags", phase, stream_tags));
    if (page_ready !== 1'b1) fail($sformatf("%s: page port not ready when idle", phase));
    if (bt_req_valid || cnt_valid || ticket_valid || word_valid || arvalid) begin
      fail($sformatf("%s: a request is still offered when idle", phase));
    end
    $display("%s: %s, %0d pages and %0d words checked, %0d errors so far",
             (errors == 0) ? "PASS" : "FAIL", phase, pages_checked, words_checked, errors);
  endtask

  task automatic clear_model();
    table_wait.delete();
    table_pending.delete();
    owner_wait.delete();
    owner_pending.delete();
    fails_expected.delete();
    tickets_expected.delete();
    stream_bursts.delete();
    stream_words.delete();
    for (int c = 0; c < CLIENTS; c++) begin
      client_bursts[c].delete();
      client_words[c].delete();
      requests_left[c] = 0;
    end
    tickets_resolved = 0;
    tickets_taken = 0;
    stream_open = 0;
    pages_left = 0;
    bt_req_waiting = 1'b0;
    cnt_waiting = 1'b0;
    ticket_waiting = 1'b0;
    word_waiting = 1'b0;
    cnt_refusing = 1'b0;
    cnt_timer = 0;
    ticket_refusing = 1'b0;
    ticket_timer = 0;
    page_valid_next = 1'b0;
    bt_rsp_valid_next = 1'b0;
    cnt_rsp_valid_next = 1'b0;
    rd_req_valid_next = '0;
    hold_next = 1'b0;
    ar_shown = 1'b0;
  endtask

  // Pick a pool base, 8 KiB aligned, while nothing is in flight
  task automatic set_pool();
    pool_base_next = POOL_FLOOR + (addr_t'(pick(0, 32767)) << 13);
    apply_inputs();
    next_cycle();
  endtask

  task automatic set_traffic(int unsigned pages, int unsigned client_requests);
    pages_left = pages;
    for (int c = 0; c < CLIENTS; c++) requests_left[c] = (c == STREAM) ? 0 : client_requests;
  endtask

  task automatic set_ports(int unsigned ready_pct);
    bt_ready_pct = pick(ready_pct, 100);
    bt_rsp_pct = pick(ready_pct, 100);
    cnt_ready_pct = pick(ready_pct, 100);
    cnt_rsp_pct = pick(ready_pct, 100);
    ticket_pct = pick(ready_pct, 100);
    ticket_stretch_max = 0;
    word_pct = pick(ready_pct, 100);
    client_valid_pct = pick(10, 60);
    client_ready_pct = pick(ready_pct, 100);
  endtask

  task automatic phase_mixed();
    $display("phase mixed: prefix and tree pages, table errors, foreign owners, other clients");
    set_pool();
    u_rom.u_mem.set_read_latency(1, 300);
    u_rom.u_mem.set_r_stall(pick(0, 30));
    u_rom.u_mem.set_backpressure(20, 0, 0);
    u_rom.u_mem.set_ordering(1'b1, 1'b1);
    set_ports(30);
    page_pct = 50;
    tree_pct = 40;
    full_pct = 50;
    table_err_pct = 10;
    foreign_pct = 15;
    word_err_pct = 10;
    bt_latency_max = 30;
    cnt_latency_max = 12;
    cnt_refuse_pct = 40;
    cnt_stretch_max = 40;
    words_after_ticket = 1'b1;
    hold_toggle = 1'b1;
    set_traffic(80, 12);
    wait_idle("phase mixed");
  endtask

  task automatic phase_refusing();
    $display("phase refusing: count port refuses for long stretches, short pages, free words");
    set_pool();
    u_rom.u_mem.set_read_latency(1, 40);
    u_rom.u_mem.set_r_stall(pick(0, 30));
    u_rom.u_mem.set_backpressure(40, 0, 0);
    u_rom.u_mem.set_ordering(1'b0, 1'b1);
    set_ports(20);
    ticket_stretch_max = 1500;
    page_pct = 80;
    tree_pct = 10;
    full_pct = 20;
    table_err_pct = 5;
    foreign_pct = 20;
    word_err_pct = 5;
    bt_latency_max = 8;
    cnt_latency_max = 6;
    cnt_refuse_pct = 70;
    cnt_stretch_max = 120;
    words_after_ticket = 1'b0;
    hold_toggle = 1'b1;
    set_traffic(60, 4);
    wait_idle("phase refusing");
  endtask

  task automatic phase_stream();
    $display("phase stream: full prefix pages alone at 200..500 cycles of latency");
    set_pool();
    u_rom.u_mem.set_read_latency(200, 500);
    u_rom.u_mem.set_r_stall(10);
    u_rom.u_mem.set_backpressure(0, 0, 0);
    u_rom.u_mem.set_ordering(1'b1, 1'b1);
    set_ports(90);
    word_pct = pick(20, 40);
    page_pct = 100;
    tree_pct = 0;
    full_pct = 100;
    table_err_pct = 0;
    foreign_pct = 0;
    word_err_pct = 0;
    bt_latency_max = 4;
    cnt_latency_max = 4;
    cnt_refuse_pct = 10;
    cnt_stretch_max = 4;
    words_after_ticket = 1'b1;
    hold_toggle = 1'b0;
    hold_next = 1'b0;
    set_traffic(24, 0);
    wait_idle("phase stream");
  endtask

  task automatic phase_reset();
    int unsigned run = pick(100, 2000);
    $display("phase reset: reset after %0d cycles of traffic", run);
    set_pool();
    u_rom.u_mem.set_read_latency(1, 200);
    set_ports(40);
    page_pct = 60;
    tree_pct = 30;
    full_pct = 50;
    table_err_pct = 10;
    foreign_pct = 10;
    cnt_refuse_pct = 50;
    cnt_stretch_max = 30;
    hold_toggle = 1'b1;
    set_traffic(1000, 1000);
    repeat (run) next_cycle();

    // Reset between clock edges, in mid-traffic
    #2 rst_ni = 1'b0;
    clear_model();
    apply_inputs();
    repeat (pick(1, 5)) next_cycle();
    @(negedge clk_i);
    rst_ni = 1'b1;

    // Offer a page in the first cycle after reset
    next_page();
    apply_inputs();
    next_cycle();
    set_traffic(20, 4);
    wait_idle("phase reset");
  endtask

  // Stream at its limit and the other clients crowding the shared tags, with descriptor fetches
  // among them
  task automatic phase_descriptor();
    $display("phase descriptor: full prefix pages, every other client busy, descriptor fetches");
    set_pool();
    u_rom.u_mem.set_read_latency(300, 500);
    u_rom.u_mem.set_r_stall(10);
    u_rom.u_mem.set_backpressure(0, 0, 0);
    u_rom.u_mem.set_ordering(1'b1, 1'b1);
    set_ports(90);
    page_pct = 100;
    tree_pct = 0;
    full_pct = 100;
    table_err_pct = 0;
    foreign_pct = 0;
    word_err_pct = 0;
    bt_latency_max = 4;
    cnt_latency_max = 4;
    cnt_refuse_pct = 0;
    words_after_ticket = 1'b1;
    hold_toggle = 1'b0;
    hold_next = 1'b0;
    set_traffic(40, 30);
    requests_left[DESC] = 0;
    client_valid_pct = 100;
    client_ready_pct = 20;
    desc_left = 12;
    desc_wait = 0;
    desc_wait_max = 0;
    wait_idle("phase descriptor");
    $display("phase descriptor: %0d fetches granted with every shared tag busy, longest wait %0d cycles, stream at up to %0d tags then",
             seen_desc_crowded, desc_wait_max, desc_stream_most);
    if (desc_left != 0) fail("phase descriptor: not every descriptor fetch was offered");
    if (seen_desc_crowded == 0) fail("phase descriptor: no fetch met a crowded read path");
    if (desc_wait_max > 1) fail($sformatf("phase descriptor: a fetch waited %0d cycles", desc_wait_max));
  endtask

  task automatic check_scenarios();
    $display("scenarios: table errors %0d, foreign owners %0d, owners matched %0d, tree pages %0d",
             seen_table_err, seen_foreign, seen_owner_ok, seen_tree);
    $display("scenarios: short pairs %0d, owner reads refused %0d, table requests refused %0d",
             seen_short_pair, seen_cnt_refused, seen_bt_refused);
    $display("scenarios: tickets stalled %0d, pages waiting %0d, error words %0d",
             seen_ticket_stall, seen_page_wait, seen_word_err);
    $display("scenarios: stream at 12 tags %0d, client words %0d", seen_tags_max,
             seen_client_words);
    $display("scenarios: ticket queue full %0d, resolved-page queue full %0d", seen_tickets_full,
             seen_pages_full);
    $display("attributes: %0d AR cycles checked, %0d setting changes under a waiting AR",
             attrs_checked, seen_attr_change);
    if (seen_table_err == 0 || seen_foreign == 0 || seen_owner_ok == 0 || seen_tree == 0 ||
        seen_short_pair == 0 || seen_cnt_refused == 0 || seen_bt_refused == 0 ||
        seen_ticket_stall == 0 || seen_page_wait == 0 || seen_word_err == 0 ||
        seen_tags_max == 0 || seen_client_words == 0 || seen_tickets_full == 0 ||
        seen_pages_full == 0 || seen_attr_change == 0) begin
      fail("the phases missed a scenario");
    end
  endtask

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_kv_fetch: seed %0d", seed);
    errors = 0;
    cycle = 0;
    last_progress = 0;
    words_checked = 0;
    pages_checked = 0;
    hold_timer = 0;
    tree_area = 0;
    seen_table_err = 0;
    seen_foreign = 0;
    seen_owner_ok = 0;
    seen_tree = 0;
    seen_short_pair = 0;
    seen_cnt_refused = 0;
    seen_bt_refused = 0;
    seen_ticket_stall = 0;
    seen_tickets_full = 0;
    seen_pages_full = 0;
    seen_page_wait = 0;
    seen_word_err = 0;
    seen_tags_max = 0;
    seen_client_words = 0;
    desc_left = 0;
    desc_wait = 0;
    desc_wait_max = 0;
    seen_desc_crowded = 0;
    desc_stream_most = 0;
    for (int c = 0; c < CLIENTS; c++) client_page[c] = 0;
    pool_base_next = POOL_FLOOR;
    page_next = '0;
    ticket_ready_next = 1'b0;
    word_ready_next = 1'b0;
    bt_req_ready_next = 1'b0;
    bt_rsp_next = '0;
    cnt_ready_next = 1'b0;
    cnt_rsp_next = '0;
    rd_req_next = '0;
    rd_req_sel_next = '0;
    attr_cfg_next = '0;
    ar_shown = 1'b0;
    attr_timer = 0;
    attrs_checked = 0;
    seen_attr_change = 0;
    rd_word_ready_next = '0;
    words_after_ticket = 1'b1;
    hold_toggle = 1'b0;
    clear_model();
    apply_inputs();

    // Assert reset with an edge, as the flops start from random state
    #1 rst_ni = 1'b0;
    repeat (5) next_cycle();
    @(negedge clk_i);
    rst_ni = 1'b1;

    phase_mixed();
    phase_refusing();
    phase_stream();
    phase_descriptor();
    phase_reset();
    check_scenarios();

    if (u_rom.u_mem.protocol_errors != 0) begin
      fail($sformatf("%0d AXI rule breaches", u_rom.u_mem.protocol_errors));
    end
    if (errors == 0) begin
      $display("PASS: tb_kv_fetch seed %0d, %0d pages and %0d words checked", seed, pages_checked,
               words_checked);
    end else begin
      $fatal(1, "FAIL: tb_kv_fetch seed %0d, %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
