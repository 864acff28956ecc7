// Read path testbench

module tb_rd_path;
  import yr_pkg::*;
  import yr_tb_pkg::*;

  localparam int unsigned CLIENTS = NUM_RD_CLIENTS;
  localparam int STREAM = int'(RD_STREAM);
  localparam int SETUP = int'(RD_SETUP);
  localparam int DESC = int'(RD_DESC);
  localparam int unsigned KEPT_TAG = NUM_RD_TAGS - 1;
  localparam int unsigned PAGE = 4096;
  localparam int unsigned BEATS_PER_PAGE = PAGE / BEAT_BYTES;
  localparam int unsigned STALL_LIMIT = 20000;
  localparam int unsigned THROUGHPUT_PAIRS = 200;
  localparam int unsigned THROUGHPUT_WARMUP = 1000;
  localparam real THROUGHPUT_TARGET = 85.0;
  localparam int unsigned CREDIT_MAX = 2 * MAX_BURST_BEATS;

  typedef struct {
    addr_t addr;
    int unsigned beats;
    bit last;
    bit is_v;
  } word_exp_t;

  typedef struct {
    addr_t addr;
    int unsigned beats;
  } burst_t;

  logic clk_i;
  logic rst_ni = 1'b1;

  logic [CLIENTS-1:0] req_valid;
  rd_req_t [CLIENTS-1:0] req;
  logic [CLIENTS-1:0] req_ready;
  rd_word_t word;
  logic stream_is_v;
  logic [CLIENTS-1:0] word_valid;
  logic [CLIENTS-1:0] word_ready;
  logic hold;

  // Next values of the inputs, applied as whole vectors after each edge
  logic [CLIENTS-1:0] req_valid_next;
  rd_req_t [CLIENTS-1:0] req_next;
  logic [CLIENTS-1:0] word_ready_next;
  logic hold_next;
  logic [NUM_CONTEXTS-1:0] loading;
  logic [NUM_CONTEXTS-1:0] loading_next;
  ctx_t stream_ctx;
  ctx_t stream_ctx_next;
  int unsigned seen_held_words;
  bit held_at_grant[NUM_RD_TAGS];
  ctx_t ctx_at_grant[NUM_RD_TAGS];
  logic [4:0] stream_tags;
  access_sel_t [CLIENTS-1:0] req_sel;
  access_sel_t [CLIENTS-1:0] req_sel_next;
  axi_attr_cfg_t attr_cfg;
  axi_attr_cfg_t attr_cfg_next;

  logic arvalid;
  logic arready;
  logic [AXI_RID_W-1:0] arid;
  addr_t araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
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

  yr_rd_path u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .req_sel_i      (req_sel),
      .req_ready_o    (req_ready),
      .word_o         (word),
      .stream_is_v_o  (stream_is_v),
      .word_valid_o   (word_valid),
      .word_ready_i   (word_ready),
      .hold_i         (hold),
      .stream_held_i  (loading[stream_ctx]),
      .stream_ctx_i   (stream_ctx),
      .loading_i      (loading),
      .stream_tags_o  (stream_tags),
      .attr_cfg_i     (attr_cfg),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arprot_o (arprot),
      .m_axi_arcache_o(arcache),
      .m_axi_arqos_o  (arqos),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast)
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
  int unsigned requests_left[CLIENTS];
  int unsigned valid_pct[CLIENTS];
  int unsigned ready_pct[CLIENTS];
  int unsigned max_beats;
  int unsigned error_pct;
  bit stream_full_bursts;
  bit hold_toggle;

  // Expected words and tag model
  word_exp_t expected[CLIENTS][$];
  burst_t stream_k;
  bit stream_k_open;
  int unsigned page_next[CLIENTS];
  bit error_beat[addr_t];
  bit injected_burst[int unsigned];
  int injected_beat[int unsigned];
  int unsigned ar_number;
  bit tag_open[NUM_RD_TAGS];
  int unsigned stream_held;
  bit stream_owed;
  int unsigned credit;
  longint unsigned words_checked;
  longint unsigned bursts_issued;
  int unsigned hold_timer;
  int unsigned clients_n;

  // Scenarios the random phases must reach
  int unsigned seen_stream_full;
  int unsigned seen_stream_held;
  int unsigned seen_stream_turn;
  int unsigned seen_tags_exhausted;
  int unsigned seen_error_words;
  int unsigned seen_interleave;
  int unsigned seen_stream_paced;
  logic [AXI_RID_W-1:0] last_rid;
  bit last_rid_mid;

  // Access attributes: the class of each request by address, and the settings an AR showed first
  access_sel_t sel_of[addr_t];
  bit ar_shown;
  axi_attr_t ar_attr;
  int unsigned attr_timer;
  longint unsigned attrs_checked;
  int unsigned seen_attr_change;
  int unsigned seen_urgent;
  int unsigned seen_setup_first;
  int unsigned seen_desc_first;
  int unsigned seen_kept_tag;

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

  function automatic access_sel_t random_sel();
    access_sel_t sel;
    sel.kind   = access_kind_e'(pick(0, NUM_ACCESS_KINDS - 1));
    sel.urgent = chance(30);
    return sel;
  endfunction

  // Place every request in a 4 KiB page of its own, so addresses name requests
  function automatic burst_t new_burst(int c, int unsigned beats);
    burst_t burst;
    int unsigned offset = pick(0, BEATS_PER_PAGE - beats);
    burst.addr = (addr_t'(32'(c + 1)) << 34) + (addr_t'(page_next[c]) << 12) +
        addr_t'(offset * BEAT_BYTES);
    burst.beats = beats;
    page_next[c]++;

    // Give some beats data of their own
    for (int b = 0; b < int'(beats); b++) begin
      if (chance(30)) begin
        u_rom.u_mem.preload(burst.addr + addr_t'(b * BEAT_BYTES), {
                      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
                      });
      end
    end

    // Mark a run of beats as failing
    if (chance(error_pct)) begin
      int unsigned first = pick(0, beats - 1);
      int unsigned last = pick(first, beats - 1);
      addr_t lo = burst.addr + addr_t'(first * BEAT_BYTES);
      addr_t hi = burst.addr + addr_t'(last * BEAT_BYTES);
      u_rom.u_mem.add_error_range(lo, hi + addr_t'(32'(BEAT_BYTES - 1)),
                                  chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR, 1'b1, 1'b0);
      for (int unsigned b = first; b <= last; b++) error_beat[burst.addr+addr_t'(b*BEAT_BYTES)] = 1;
    end
    return burst;
  endfunction

  function automatic int unsigned random_beats();
    if (chance(40)) return max_beats;
    return pick(1, max_beats);
  endfunction

  function automatic void push_words(int c, burst_t burst, int unsigned first, int unsigned count,
                                     bit is_v);
    int unsigned words = (burst.beats + ROB_BEATS_PER_WORD - 1) / ROB_BEATS_PER_WORD;
    if (c < 0 || c >= CLIENTS) return;
    for (int unsigned w = first; w < first + count; w++) begin
      word_exp_t entry;
      entry.addr  = burst.addr + addr_t'(w * ROB_BEATS_PER_WORD * BEAT_BYTES);
      entry.beats = (w == words - 1) ? burst.beats - w * ROB_BEATS_PER_WORD : ROB_BEATS_PER_WORD;
      entry.last  = w == words - 1;
      entry.is_v  = is_v;
      expected[c].push_back(entry);
    end
  endfunction

  // Expect the stream in chunks of eight words: K, V, then the rest of K and V
  function automatic void expect_stream(burst_t burst, bit is_v);
    int unsigned words = (burst.beats + ROB_BEATS_PER_WORD - 1) / ROB_BEATS_PER_WORD;
    int unsigned first = (words < 8) ? words : 8;
    if (!is_v) begin
      push_words(STREAM, burst, 0, first, 1'b0);
    end else begin
      push_words(STREAM, burst, 0, first, 1'b1);
      push_words(STREAM, stream_k, 8, words - first, 1'b0);
      push_words(STREAM, burst, 8, words - first, 1'b1);
    end
  endfunction

  function automatic void next_request(int c);
    burst_t burst;
    if (c == STREAM) begin
      if (stream_k_open) begin
        burst = new_burst(c, stream_k.beats);
      end else begin
        if (requests_left[c] == 0) return;
        requests_left[c]--;
        burst = new_burst(c, stream_full_bursts ? MAX_BURST_BEATS : random_beats());
      end
    end else begin
      if (requests_left[c] == 0) return;
      requests_left[c]--;
      burst = new_burst(c, random_beats());
    end
    req_next[c].addr = burst.addr;
    req_next[c].beats_m1 = BEATS_W'(burst.beats - 1);
    req_sel_next[c] = random_sel();
    req_valid_next[c] = 1'b1;
  endfunction

  // Check one delivered word against the memory and the error map
  function automatic void check_word(int c);
    word_exp_t entry;
    bit err = 1'b0;
    if (expected[c].size() == 0) begin
      fail($sformatf("client %0d got a word it never asked for", c));
      return;
    end
    entry = expected[c].pop_front();
    for (int unsigned b = 0; b < entry.beats; b++) begin
      addr_t addr = entry.addr + addr_t'(b * BEAT_BYTES);
      logic [AXI_DATA_W-1:0] data = u_rom.u_mem.peek(addr);
      if (word.data[b*AXI_DATA_W+:AXI_DATA_W] !== data) begin
        fail($sformatf("client %0d word at 0x%0h beat %0d: data mismatch", c, entry.addr, b));
      end
      if (error_beat.exists(addr)) err = 1'b1;
    end
    if (err) seen_error_words++;
    if (word.beats_m1 !== 2'(entry.beats - 1)) begin
      fail($sformatf(
           "client %0d word at 0x%0h: %0d beats, expected %0d",
           c,
           entry.addr,
           int'(word.beats_m1) + 1,
           entry.beats
           ));
    end
    if (word.last !== entry.last) begin
      fail($sformatf(
           "client %0d word at 0x%0h: last %0b, expected %0b", c, entry.addr, word.last, entry.last
           ));
    end
    if (word.err !== err) begin
      fail($sformatf("client %0d word at 0x%0h: err %0b, expected %0b", c, entry.addr, word.err, err
           ));
    end
    if (c == STREAM && stream_is_v !== entry.is_v) begin
      fail($sformatf(
           "stream word at 0x%0h: is_v %0b, expected %0b", entry.addr, stream_is_v, entry.is_v));
    end
    if (entry.last && c == STREAM) stream_held--;
    words_checked++;
  endfunction

  // Check the documented grant rule and the stream's tag limit
  function automatic void check_grants();
    logic [CLIENTS-1:0] granted = req_valid & req_ready;
    logic [CLIENTS-1:0] others = req_valid;
    int unsigned limit = (u_dut.tag_held != '0) ? STREAM_TAGS_LOADING :
                         hold ? STREAM_TAGS_HELD : STREAM_TAGS_MAX;
    bit below_limit = req_valid[STREAM] && stream_held < limit;
    bit stream_eligible = below_limit && credit >= MAX_BURST_BEATS;
    others[STREAM] = 1'b0;
    if (below_limit && !stream_eligible) seen_stream_paced++;
    if (req_valid[STREAM] && stream_held >= STREAM_TAGS_MAX) seen_stream_full++;
    if (req_valid[STREAM] && hold && stream_held >= STREAM_TAGS_HELD) seen_stream_held++;
    if (granted[STREAM] && others != '0) seen_stream_turn++;
    if (u_dut.tag_busy == '1) seen_tags_exhausted++;
    if (!$onehot0(granted)) fail($sformatf("several grants at once: %b", granted));
    if (int'(stream_tags) != int'(stream_held)) begin
      fail($sformatf("stream holds %0d tags, the path reports %0d", stream_held, stream_tags));
    end
    // A descriptor fetch ranks first and may always take the kept tag
    if (granted != '0 && !granted[DESC] && u_dut.grant_tag == AXI_RID_W'(KEPT_TAG)) begin
      fail($sformatf("client %0d granted the descriptor's kept tag", $clog2(granted)));
    end
    if (req_valid[DESC] && !granted[DESC] && !u_dut.tag_busy[KEPT_TAG] &&
        !u_dut.u_issue.skid_valid_q) begin
      fail("descriptor fetch not granted with its kept tag free");
    end
    if (granted[DESC]) begin
      if (!u_dut.tag_busy[KEPT_TAG] && u_dut.grant_tag != AXI_RID_W'(KEPT_TAG)) begin
        fail($sformatf("descriptor fetch took tag %0d with its kept tag free", u_dut.grant_tag));
      end
      if (others != (CLIENTS'(1) << DESC) || stream_eligible) seen_desc_first++;
      if (u_dut.tag_busy[KEPT_TAG-1:0] == '1) seen_kept_tag++;
    end
    if (granted[STREAM]) begin
      if (!below_limit)
        fail($sformatf("stream granted at %0d tags, limit %0d", stream_held, limit));
      if (credit < MAX_BURST_BEATS)
        fail($sformatf("stream granted with %0d beats of credit", credit));
      if (others != '0 && !stream_owed) fail("stream granted ahead of a waiting client");
      if (req_valid[DESC]) fail("stream granted ahead of a descriptor fetch");
      if (req_valid[SETUP] && req_sel[SETUP].urgent) fail("stream granted ahead of a new job's setup read");
      stream_owed = 1'b0;
      stream_held++;
    end else if (granted != '0) begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (c != DESC && granted[c] && others[DESC]) begin
          fail($sformatf("client %0d granted over a descriptor fetch", c));
        end
        if (c != DESC && granted[c] && (others & ((CLIENTS'(1) << c) - 1)) != '0) begin
          fail($sformatf("client %0d granted over a higher-priority client", c));
        end
      end
      // A descriptor fetch or a new job's setup read goes ahead of the stream even when the
      // stream is owed a grant, and the stream keeps its turn
      if (stream_eligible && stream_owed) begin
        if (granted[SETUP] && req_sel[SETUP].urgent) begin
          seen_setup_first++;
        end else if (!granted[DESC]) begin
          fail("stream passed over twice");
        end
      end
      stream_owed = stream_eligible;
    end else if (!stream_eligible) begin
      stream_owed = 1'b0;
    end

    // Earn a beat of credit per cycle and pay for each stream burst
    if (credit < CREDIT_MAX) credit++;
    if (granted[STREAM]) credit -= int'(req[STREAM].beats_m1) + 1;
  endfunction

  // Mirror the memory's injected errors and check tag use on the bus
  function automatic void watch_bus();
    if (arvalid) begin
      axi_attr_t shown = '{prot: arprot, cache: arcache, qos: arqos};
      if (!ar_shown) begin
        if (!sel_of.exists(araddr)) begin
          fail($sformatf("AR at 0x%0h matches no request", araddr));
        end else begin
          ar_attr = expected_attr(attr_cfg, sel_of[araddr]);
          if (sel_of[araddr].urgent) seen_urgent++;
        end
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
    if (arvalid && arready) begin
      if (tag_open[arid]) fail($sformatf("ARID %0d issued while outstanding", arid));
      tag_open[arid] = 1'b1;
      if (injected_burst.exists(ar_number)) begin
        for (int b = 0; b <= int'(arlen); b++) begin
          if (injected_beat[ar_number] < 0 || injected_beat[ar_number] == b) begin
            error_beat[araddr+addr_t'(b*BEAT_BYTES)] = 1'b1;
          end
        end
      end
      ar_number++;
    end
    if (rvalid && rready) begin
      if (!tag_open[rid]) fail($sformatf("R beat on idle ID %0d", rid));
      if (rlast) tag_open[rid] = 1'b0;
      if (last_rid_mid && rid != last_rid) seen_interleave++;
      last_rid = rid;
      last_rid_mid = !rlast;
    end
  endfunction

  task automatic accept_request(int c);
    burst_t burst;
    burst.addr = req[c].addr;
    burst.beats = int'(req[c].beats_m1) + 1;
    sel_of[burst.addr] = req_sel[c];
    bursts_issued++;
    if (c == STREAM) begin
      expect_stream(burst, stream_k_open);
      if (!stream_k_open) stream_k = burst;
      stream_k_open = !stream_k_open;
    end else begin
      push_words(c, burst, 0, (burst.beats + 3) / 4, 1'b0);
    end
    req_valid_next[c] = 1'b0;
  endtask

  task automatic drive();
    int taken = -1;
    int granted = -1;
    check_grants();

    // Find the word and the grant of this cycle, at most one of each
    for (int c = 0; c < CLIENTS; c++) begin
      if (word_valid[c] && word_ready[c]) taken = c;
      if (req_valid[c] && req_ready[c]) granted = c;
    end
    if (taken >= 0) begin
      check_word(taken);
      last_progress = cycle;
    end
    if (granted >= 0) begin
      accept_request(granted);
      last_progress = cycle;
    end

    // Start requests, with the V burst right behind its K burst. The loop bound is a variable so
    // that the simulator keeps one copy of the request code instead of one per client.
    for (int c = 0; c < int'(clients_n); c++) begin
      bit free_client = !req_valid[c] || c == granted;
      bit follow_k = c == granted && c == STREAM && stream_k_open;
      if (free_client && (follow_k || chance(valid_pct[c]))) next_request(c);
      word_ready_next[c] = chance(ready_pct[c]);
    end

    // Change the attribute settings now and then, also while an AR waits
    if (attr_timer == 0) begin
      for (int k = 0; k < NUM_ACCESS_KINDS; k++) begin
        attr_cfg_next.kind[k] = axi_attr_t'($urandom);
      end
      attr_cfg_next.urgent_qos = AXI_QOS_W'($urandom);
      attr_timer = pick(1, 60);
      if (arvalid && !arready) seen_attr_change++;
    end else begin
      attr_timer--;
    end

    // Toggle the stream hold now and then
    if (hold_toggle) begin
      if (hold_timer == 0) begin
        hold_next  = !hold_next;
        hold_timer = pick(20, 600);
        loading_next = chance(50) ? '0 : NUM_CONTEXTS'($urandom);
        stream_ctx_next = ctx_t'($urandom);
      end else begin
        hold_timer--;
      end
    end
  endtask

  task automatic step();
    cycle++;
    // Note each stream burst's flag and context at its grant. No word of a flagged burst may be
    // read from the buffer while its context is loading.
    if (rst_ni && u_dut.u_deliver.stream_have &&
        held_at_grant[u_dut.u_deliver.cand_tag[STREAM]] &&
        loading[ctx_at_grant[u_dut.u_deliver.cand_tag[STREAM]]])
      seen_held_words++;
    if (rst_ni && u_dut.u_deliver.picked && u_dut.u_deliver.pick[STREAM] &&
        held_at_grant[u_dut.u_deliver.pick_tag] && loading[ctx_at_grant[u_dut.u_deliver.pick_tag]])
      fail("stream word read out while its context is loading");
    if (!rst_ni) held_at_grant = '{default: 1'b0};
    if (rst_ni && u_dut.grant_valid && u_dut.grant_client == STREAM) begin
      held_at_grant[u_dut.grant_tag] = loading[stream_ctx];
      ctx_at_grant[u_dut.grant_tag] = stream_ctx;
    end
    if (rst_ni) begin
      watch_bus();
      drive();
      if (cycle - last_progress > longint'(STALL_LIMIT)) begin
        $fatal(1, "FAIL: no progress for %0d cycles", STALL_LIMIT);
      end
    end
  endtask

  task automatic apply_inputs();
    req_valid  <= req_valid_next;
    req        <= req_next;
    req_sel    <= req_sel_next;
    attr_cfg   <= attr_cfg_next;
    word_ready <= word_ready_next;
    hold       <= hold_next;
    loading    <= loading_next;
    stream_ctx <= stream_ctx_next;
  endtask

  // Advance one clock and run the traffic and checks of that edge
  task automatic next_cycle();
    @(posedge clk_i);
    step();
    apply_inputs();
  endtask

  function automatic bit idle();
    if (req_valid_next != '0 || stream_k_open) return 1'b0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (requests_left[c] != 0 || expected[c].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_idle(string phase);
    while (!idle()) next_cycle();
    repeat (4) next_cycle();
    if (stream_tags != '0) fail($sformatf("%s: stream still holds %0d tags", phase, stream_tags));
    $display("%s: %s, %0d bursts, %0d words checked, %0d errors so far",
             (errors == 0) ? "PASS" : "FAIL", phase, bursts_issued, words_checked, errors);
  endtask

  task automatic clear_model();
    for (int c = 0; c < CLIENTS; c++) begin
      expected[c].delete();
      requests_left[c] = 0;
    end
    foreach (tag_open[t]) tag_open[t] = 1'b0;
    stream_k_open = 1'b0;
    stream_held = 0;
    stream_owed = 1'b0;
    credit = CREDIT_MAX;
    req_valid_next = '0;
    ar_shown = 1'b0;
  endtask

  task automatic set_traffic(int unsigned bursts, int unsigned beats, int unsigned valid_lo,
                             int unsigned ready_lo);
    for (int c = 0; c < CLIENTS; c++) begin
      requests_left[c] = bursts;
      valid_pct[c] = pick(valid_lo, 100);
      ready_pct[c] = pick(ready_lo, 100);
    end
    max_beats = beats;
  endtask

  // Inject errors on a few bursts by their number on the AR channel
  task automatic inject_by_count(int unsigned count, int unsigned span);
    for (int i = 0; i < int'(count); i++) begin
      int unsigned number = ar_number + pick(0, span);
      int beat = chance(50) ? -1 : int'(pick(0, 3));
      injected_burst[number] = 1'b1;
      injected_beat[number]  = beat;
      u_rom.u_mem.add_read_error(number, beat, chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
    end
  endtask

  task automatic phase_random();
    int unsigned stall = pick(0, 30);
    $display("phase random: latency 1..500, R stalls %0d%%, AR backpressure 20%%", stall);
    u_rom.u_mem.set_read_latency(1, 500);
    u_rom.u_mem.set_r_stall(stall);
    u_rom.u_mem.set_backpressure(20, 0, 0);
    u_rom.u_mem.set_ordering(1'b1, 1'b1);
    error_pct = 15;
    stream_full_bursts = 1'b0;
    hold_toggle = 1'b1;
    inject_by_count(6, 150);
    set_traffic(28, MAX_BURST_BEATS, 20, 40);
    wait_idle("phase random");
  endtask

  task automatic phase_stream();
    int unsigned stall = pick(0, 30);
    $display("phase stream: latency 200..500, R stalls %0d%%, light traffic on the other clients",
             stall);
    u_rom.u_mem.set_read_latency(200, 500);
    u_rom.u_mem.set_r_stall(stall);
    u_rom.u_mem.set_backpressure(10, 0, 0);
    u_rom.u_mem.set_ordering(1'b1, 1'b1);
    error_pct = 10;
    set_traffic(4, MAX_BURST_BEATS, 10, 60);
    requests_left[STREAM] = 40;
    valid_pct[STREAM] = 100;
    ready_pct[STREAM] = 90;
    wait_idle("phase stream");
  endtask

  task automatic phase_short();
    int unsigned stall = pick(0, 30);
    $display("phase short: latency 1..8, R stalls %0d%%, no interleave, AR backpressure 50%%",
             stall);
    u_rom.u_mem.set_read_latency(1, 8);
    u_rom.u_mem.set_r_stall(stall);
    u_rom.u_mem.set_backpressure(50, 0, 0);
    u_rom.u_mem.set_ordering(1'b0, 1'b1);
    error_pct = 10;
    inject_by_count(4, 200);
    set_traffic(60, 9, 50, 30);
    wait_idle("phase short");
  endtask

  task automatic phase_reset();
    int unsigned run = pick(200, 3000);
    $display("phase reset: reset after %0d cycles of traffic", run);
    u_rom.u_mem.set_read_latency(1, 500);
    u_rom.u_mem.set_r_stall(pick(0, 30));
    u_rom.u_mem.set_backpressure(20, 0, 0);
    u_rom.u_mem.set_ordering(1'b1, 1'b1);
    set_traffic(1000, MAX_BURST_BEATS, 40, 50);
    repeat (run) next_cycle();

    // Reset between clock edges, in mid-traffic
    #2 rst_ni = 1'b0;
    clear_model();
    hold_next = 1'b0;
    loading_next = '0;
    apply_inputs();
    repeat (pick(1, 5)) next_cycle();
    @(negedge clk_i);
    rst_ni = 1'b1;

    // Ask in the first cycle after reset, on the stream and on the setup client
    requests_left[SETUP] = 1;
    requests_left[STREAM] = 1;
    next_request(SETUP);
    next_request(STREAM);
    apply_inputs();
    next_cycle();
    set_traffic(10, MAX_BURST_BEATS, 40, 50);
    wait_idle("phase reset");
  endtask

  // Fill every tag the other clients may hold, then ask for a descriptor
  task automatic phase_kept_tag();
    int unsigned waited = 0;
    $display("phase kept tag: the other clients hold all the tags they may, then a descriptor fetch");
    u_rom.u_mem.set_read_latency(300, 500);
    u_rom.u_mem.set_r_stall(10);
    u_rom.u_mem.set_backpressure(0, 0, 0);
    u_rom.u_mem.set_ordering(1'b1, 1'b1);
    error_pct = 0;
    hold_toggle = 1'b0;
    hold_next = 1'b0;
    loading_next = '0;
    stream_full_bursts = 1'b1;
    for (int c = 0; c < CLIENTS; c++) begin
      requests_left[c] = (c == DESC || c == int'(RD_KVW)) ? 0 : 1;
      valid_pct[c] = 100;
      ready_pct[c] = 0;
    end
    requests_left[STREAM] = STREAM_TAGS_MAX / 2;
    ready_pct[DESC] = 100;

    // Wait for the stream at its limit and every shared tag busy
    while (!(u_dut.tag_busy[KEPT_TAG-1:0] == '1 && stream_tags == 5'(STREAM_TAGS_MAX))) begin
      next_cycle();
      if (++waited > 4000) begin
        fail("phase kept tag: the shared tags never all became busy");
        break;
      end
    end
    $display("phase kept tag: %0d shared tags busy, %0d of them the stream's, after %0d cycles",
             $countones(u_dut.tag_busy[KEPT_TAG-1:0]), stream_tags, waited);

    // Ask for a descriptor and expect the kept tag on the AR channel within three cycles
    requests_left[DESC] = 1;
    next_request(DESC);
    waited = 0;
    while (!(arvalid && arid == AXI_RID_W'(KEPT_TAG))) begin
      next_cycle();
      if (++waited > 3) begin
        fail("phase kept tag: the descriptor fetch got no tag");
        break;
      end
    end
    $display("phase kept tag: descriptor AR on tag %0d %0d cycles after its request", arid, waited);

    // Let every client drain
    for (int c = 0; c < CLIENTS; c++) ready_pct[c] = 100;
    wait_idle("phase kept tag");
  endtask

  // Run the stream alone and measure the share of cycles with an R beat
  task automatic phase_throughput(string order, int unsigned latency_min, int unsigned latency_max,
                                  bit in_order, bit interleave, bit enforce);
    real share;
    longint unsigned beats;
    longint unsigned cycles;
    $display("phase throughput (%s): stream pairs of 64 beats, latency %0d..%0d, R stalls 10%%",
             order, latency_min, latency_max);
    u_rom.u_mem.set_read_latency(latency_min, latency_max);
    u_rom.u_mem.set_r_stall(10);
    u_rom.u_mem.set_backpressure(0, 0, 0);
    u_rom.u_mem.set_ordering(interleave, 1'b1);
    u_rom.u_mem.set_read_in_order(in_order);
    u_rom.u_mem.clear_errors();
    injected_burst.delete();
    injected_beat.delete();
    error_pct = 0;
    hold_toggle = 1'b0;
    hold_next = 1'b0;
    loading_next = '0;
    stream_full_bursts = 1'b1;
    for (int c = 0; c < CLIENTS; c++) begin
      requests_left[c] = 0;
      valid_pct[c] = 100;
      ready_pct[c] = 100;
    end
    requests_left[STREAM] = THROUGHPUT_PAIRS;

    // Measure from the first beat plus a warm-up to the last request
    while (!(rvalid && rready)) next_cycle();
    repeat (THROUGHPUT_WARMUP) next_cycle();
    u_rom.u_mem.clear_stats();
    while (requests_left[STREAM] != 0 || stream_k_open || req_valid_next[STREAM]) next_cycle();
    beats  = u_rom.u_mem.r_beat_count;
    cycles = u_rom.u_mem.cycle_count;
    share  = 100.0 * real'(beats) / real'(cycles);
    $display("read-beat share (%s): %0.2f%% (%0d beats in %0d cycles), target %0.0f%%", order,
             share, beats, cycles, THROUGHPUT_TARGET);
    if (!enforce) $display("read-beat share (%s) is reported only", order);
    if (enforce && share < THROUGHPUT_TARGET) begin
      fail($sformatf("read-beat share %0.2f%% below target", share));
    end
    wait_idle({"phase throughput (", order, ")"});
    u_rom.u_mem.set_read_in_order(1'b0);
  endtask

  task automatic check_scenarios();
    $display(
        "attributes: %0d AR cycles checked, %0d urgent bursts, %0d setting changes under a waiting AR",
        attrs_checked, seen_urgent, seen_attr_change);
    if (seen_urgent == 0 || seen_attr_change == 0)
      fail("the random phases missed an attribute case");
    $display("scenarios: %0d grants to a new job's setup read over an owed stream, %0d cycles with the stream's next word held for a loading context",
             seen_setup_first, seen_held_words);
    $display("scenarios: %0d descriptor grants over waiting clients, %0d on the kept tag with every shared tag busy",
             seen_desc_first, seen_kept_tag);
    if (seen_desc_first == 0) fail("no descriptor fetch went ahead of a waiting client");
    if (seen_kept_tag == 0) fail("no descriptor fetch took the kept tag with every shared tag busy");
    if (seen_held_words == 0) fail("no stream word was held for a loading context");
    if (seen_setup_first == 0) fail("no setup read went ahead of an owed stream");
    $display(
        "scenarios: stream at 12 tags %0d, at 9 under hold %0d, stream turns %0d, all tags busy %0d, error words %0d, interleaved beats %0d, stream paced %0d",
        seen_stream_full, seen_stream_held, seen_stream_turn, seen_tags_exhausted,
        seen_error_words, seen_interleave, seen_stream_paced);
    if (seen_stream_full == 0 || seen_stream_held == 0 || seen_stream_turn == 0 ||
        seen_tags_exhausted == 0 || seen_error_words == 0 || seen_interleave == 0 ||
        seen_stream_paced == 0) begin
      fail("the random phases missed a scenario");
    end
  endtask

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_rd_path: seed %0d", seed);
    errors = 0;
    cycle = 0;
    last_progress = 0;
    ar_number = 0;
    words_checked = 0;
    bursts_issued = 0;
    hold_timer = 0;
    clients_n = CLIENTS;
    seen_stream_full = 0;
    seen_stream_held = 0;
    seen_stream_turn = 0;
    seen_tags_exhausted = 0;
    seen_error_words = 0;
    seen_interleave = 0;
    seen_stream_paced = 0;
    last_rid = '0;
    last_rid_mid = 1'b0;
    ar_shown = 1'b0;
    attr_timer = 0;
    attrs_checked = 0;
    seen_attr_change = 0;
    seen_urgent = 0;
    seen_desc_first = 0;
    seen_kept_tag = 0;
    req_sel_next = '0;
    req_sel = '0;
    attr_cfg_next = '0;
    attr_cfg = '0;
    for (int c = 0; c < CLIENTS; c++) page_next[c] = 0;
    req_valid_next = '0;
    req_next = '0;
    word_ready_next = '0;
    hold_next = 1'b0;
    loading_next = '0;
    req_valid = '0;
    req = '0;
    word_ready = '0;
    hold = 1'b0;
    loading = '0;
    stream_ctx = '0;
    stream_ctx_next = '0;
    error_pct = 0;
    max_beats = MAX_BURST_BEATS;
    stream_full_bursts = 1'b0;
    hold_toggle = 1'b0;
    clear_model();

    // Assert reset with an edge, as the flops start from random state
    #1 rst_ni = 1'b0;
    repeat (5) next_cycle();
    @(negedge clk_i);
    rst_ni = 1'b1;

    phase_random();
    phase_stream();
    phase_short();
    phase_reset();
    phase_kept_tag();
    check_scenarios();
    phase_throughput("bursts in order", 500, 500, 1'b1, 1'b0, 1'b1);
    phase_throughput("beats interleaved", 500, 500, 1'b0, 1'b1, 1'b1);
    phase_throughput("bursts reordered", 500, 500, 1'b0, 1'b0, 1'b0);
    phase_throughput("spread, beats interleaved", 300, 700, 1'b0, 1'b1, 1'b0);
    phase_throughput("spread, bursts reordered", 300, 700, 1'b0, 1'b0, 1'b0);

    if (u_rom.u_mem.protocol_errors != 0) begin
      fail($sformatf("%0d AXI rule breaches", u_rom.u_mem.protocol_errors));
    end
    if (errors == 0) begin
      $display("PASS: tb_rd_path seed %0d, %0d words checked", seed, words_checked);
    end else begin
      $fatal(1, "FAIL: tb_rd_path seed %0d, %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
