// AXI4 memory model for unit testbenches

module yr_axi_mem #(
    parameter int unsigned ARID_W = 4,
    parameter int unsigned AWID_W = 3,
    parameter logic [63:0] SEED_SALT = 64'h0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              m_axi_awvalid_i,
    output logic              m_axi_awready_o,
    input  logic [AWID_W-1:0] m_axi_awid_i,
    input  logic [      39:0] m_axi_awaddr_i,
    input  logic [       7:0] m_axi_awlen_i,
    input  logic [       2:0] m_axi_awsize_i,
    input  logic [       1:0] m_axi_awburst_i,

    input  logic         m_axi_wvalid_i,
    output logic         m_axi_wready_o,
    input  logic [255:0] m_axi_wdata_i,
    input  logic [ 31:0] m_axi_wstrb_i,
    input  logic         m_axi_wlast_i,

    output logic              m_axi_bvalid_o,
    input  logic              m_axi_bready_i,
    output logic [AWID_W-1:0] m_axi_bid_o,
    output logic [       1:0] m_axi_bresp_o,

    input  logic              m_axi_arvalid_i,
    output logic              m_axi_arready_o,
    input  logic [ARID_W-1:0] m_axi_arid_i,
    input  logic [      39:0] m_axi_araddr_i,
    input  logic [       7:0] m_axi_arlen_i,
    input  logic [       2:0] m_axi_arsize_i,
    input  logic [       1:0] m_axi_arburst_i,

    output logic              m_axi_rvalid_o,
    input  logic              m_axi_rready_i,
    output logic [ARID_W-1:0] m_axi_rid_o,
    output logic [     255:0] m_axi_rdata_o,
    output logic [       1:0] m_axi_rresp_o,
    output logic              m_axi_rlast_o
);

  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned WORD_BYTES = DATA_W / 8;
  localparam int unsigned WORD_SHIFT = 5;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned MAX_BEATS = 64;
  localparam int unsigned MAX_W_BEATS = 256;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_FULL = 3'd5;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] word_t;
  typedef logic [ADDR_W-WORD_SHIFT-1:0] index_t;

  typedef struct {
    longint unsigned serial;
    logic [ARID_W-1:0] id;
    addr_t addr;
    int unsigned beats;
    int unsigned beat;
    longint unsigned due;
    int unsigned number;
  } read_burst_t;

  typedef struct {
    logic [AWID_W-1:0] id;
    addr_t addr;
    int unsigned beats;
    int unsigned number;
  } write_addr_t;

  typedef struct {
    word_t data[$];
    logic [WORD_BYTES-1:0] strb[$];
  } write_data_t;

  typedef struct {
    logic [AWID_W-1:0] id;
    logic [1:0] resp;
    longint unsigned due;
  } write_resp_t;

  typedef struct {
    addr_t lo;
    addr_t hi;
    logic [1:0] resp;
    bit on_read;
    bit on_write;
  } error_range_t;

  // Settings
  int unsigned rd_lat_min = 20;
  int unsigned rd_lat_max = 20;
  int unsigned b_lat_min = 10;
  int unsigned b_lat_max = 10;
  int unsigned r_stall_pct = 0;
  int unsigned ar_bp_pct = 0;
  int unsigned aw_bp_pct = 0;
  int unsigned w_bp_pct = 0;
  bit r_interleave = 1'b1;
  bit r_in_order = 1'b0;
  bit b_out_of_order = 1'b1;
  bit check_awid_unique = 1'b1;
  bit check_ready_high = 1'b1;

  // Statistics
  longint unsigned cycle_count;
  longint unsigned r_beat_count;
  longint unsigned ar_count;
  longint unsigned aw_count;
  longint unsigned w_beat_count;
  longint unsigned b_count;
  int unsigned protocol_errors;

  // Storage and error injection
  word_t mem[index_t];
  error_range_t error_ranges[$];
  logic [1:0] rd_error_burst[int unsigned];
  int rd_error_beat[int unsigned];
  logic [1:0] wr_error_burst[int unsigned];

  // Transaction state
  read_burst_t reads[$];
  write_addr_t write_addrs[$];
  write_data_t write_datas[$];
  write_data_t write_current;
  write_resp_t write_resps[$];
  int unsigned write_ids_open[logic [AWID_W-1:0]];
  longint unsigned read_serial;
  longint unsigned read_locked;
  bit read_is_locked;
  int unsigned ar_number;
  int unsigned aw_number;
  longint unsigned now;
  logic [63:0] rng_state;
  logic arready_q;
  logic awready_q;
  logic wready_q;
  logic rvalid_q;
  logic bvalid_q;
  logic reset_seen_q;

  // Previous cycle, for the stability rules
  logic prev_arvalid;
  logic prev_arready;
  logic [ARID_W+ADDR_W+8+3+2-1:0] prev_ar;
  logic prev_awvalid;
  logic prev_awready;
  logic [AWID_W+ADDR_W+8+3+2-1:0] prev_aw;
  logic prev_wvalid;
  logic prev_wready;
  logic [DATA_W+WORD_BYTES+1-1:0] prev_w;

  // Fill pattern of words never written
  function automatic word_t default_word(addr_t addr);
    word_t word;
    logic [63:0] mix;
    for (int lane = 0; lane < DATA_W / 64; lane++) begin
      mix = ((64'(addr) >> WORD_SHIFT) << 5 | 64'(lane)) * 64'h9E37_79B9_7F4A_7C15;
      mix = mix ^ (mix >> 29);
      mix = mix * 64'hBF58_476D_1CE4_E5B9;
      mix = mix ^ (mix >> 32);
      word[lane*64+:64] = mix;
    end
    return word;
  endfunction

  function automatic word_t peek(addr_t addr);
    index_t index = index_t'(addr >> WORD_SHIFT);
    if (mem.exists(index)) return mem[index];
    return default_word(addr);
  endfunction

  function automatic void preload(addr_t addr, word_t data);
    mem[index_t'(addr>>WORD_SHIFT)] = data;
  endfunction

  // Configuration. Call these after time zero so that they override the plusargs.
  function automatic void set_read_latency(int unsigned min_cycles, int unsigned max_cycles);
    rd_lat_min = (min_cycles == 0) ? 1 : min_cycles;
    rd_lat_max = (max_cycles < rd_lat_min) ? rd_lat_min : max_cycles;
  endfunction

  function automatic void set_write_latency(int unsigned min_cycles, int unsigned max_cycles);
    b_lat_min = (min_cycles == 0) ? 1 : min_cycles;
    b_lat_max = (max_cycles < b_lat_min) ? b_lat_min : max_cycles;
  endfunction

  function automatic void set_r_stall(int unsigned pct);
    r_stall_pct = pct;
  endfunction

  function automatic void set_backpressure(int unsigned ar_pct, int unsigned aw_pct,
                                           int unsigned w_pct);
    ar_bp_pct = ar_pct;
    aw_bp_pct = aw_pct;
    w_bp_pct  = w_pct;
  endfunction

  function automatic void set_ordering(bit interleave, bit b_reorder);
    r_interleave   = interleave;
    b_out_of_order = b_reorder;
  endfunction

  // Return whole R bursts in AR order, as a single-channel memory would
  function automatic void set_read_in_order(bit in_order);
    r_in_order = in_order;
  endfunction

  function automatic void set_checks(bit awid_unique, bit ready_high);
    check_awid_unique = awid_unique;
    check_ready_high  = ready_high;
  endfunction

  function automatic void add_error_range(addr_t lo, addr_t hi, logic [1:0] resp, bit on_read,
                                          bit on_write);
    error_range_t range;
    range.lo = lo;
    range.hi = hi;
    range.resp = resp;
    range.on_read = on_read;
    range.on_write = on_write;
    error_ranges.push_back(range);
  endfunction

  // A negative beat applies the response to every beat of the burst.
  function automatic void add_read_error(int unsigned burst, int beat, logic [1:0] resp);
    rd_error_burst[burst] = resp;
    rd_error_beat[burst]  = beat;
  endfunction

  function automatic void add_write_error(int unsigned burst, logic [1:0] resp);
    wr_error_burst[burst] = resp;
  endfunction

  function automatic void clear_errors();
    error_ranges.delete();
    rd_error_burst.delete();
    rd_error_beat.delete();
    wr_error_burst.delete();
  endfunction

  function automatic void clear_stats();
    cycle_count  = 0;
    r_beat_count = 0;
    ar_count     = 0;
    aw_count     = 0;
    w_beat_count = 0;
    b_count      = 0;
  endfunction

  // Random numbers
  function automatic int unsigned next_rand();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned rand_range(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + (next_rand() % (hi - lo + 1));
  endfunction

  function automatic bit rand_pct(int unsigned pct);
    return (next_rand() % 100) < pct;
  endfunction

  function automatic logic [1:0] range_error(addr_t addr, bit is_read);
    foreach (error_ranges[i]) begin
      if (addr >= error_ranges[i].lo && addr <= error_ranges[i].hi &&
          (is_read ? error_ranges[i].on_read : error_ranges[i].on_write)) begin
        return error_ranges[i].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic void breach(string what);
    protocol_errors++;
    $error("%m: AXI rule broken at cycle %0d: %s", now, what);
  endfunction

  // Burst rules shared by AR and AW
  function automatic void check_burst(string channel, addr_t addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if (burst !== BURST_INCR) breach($sformatf("%s burst type %0d is not INCR", channel, burst));
    if (size !== SIZE_FULL) breach($sformatf("%s size %0d is not 32 bytes", channel, size));
    if (addr[WORD_SHIFT-1:0] !== '0)
      breach($sformatf("%s address 0x%0h is not 32-byte aligned", channel, addr));
    if (int'(len) >= MAX_BEATS)
      breach($sformatf("%s length %0d exceeds 64 beats", channel, len + 1));
    if (int'(addr[11:0]) + (int'(len) + 1) * WORD_BYTES > PAGE_BYTES)
      breach($sformatf("%s burst at 0x%0h of %0d beats crosses 4 KiB", channel, addr, len + 1));
  endfunction

  function automatic word_t merge(word_t old, word_t data, logic [WORD_BYTES-1:0] strb);
    word_t word = old;
    for (int b = 0; b < WORD_BYTES; b++) begin
      if (strb[b]) word[b*8+:8] = data[b*8+:8];
    end
    return word;
  endfunction

  // Pair complete W bursts with their AW, write memory and schedule B
  function automatic void retire_writes();
    while (write_addrs.size() != 0 && write_datas.size() != 0) begin
      write_addr_t aw = write_addrs.pop_front();
      write_data_t w = write_datas.pop_front();
      write_resp_t b;
      b.id   = aw.id;
      b.resp = RESP_OKAY;
      if (w.data.size() != aw.beats) begin
        breach(
            $sformatf(
            "W burst of %0d beats for AWID %0d with AWLEN+1 = %0d", w.data.size(), aw.id, aw.beats
            ));
      end
      for (int i = 0; i < w.data.size() && i < aw.beats; i++) begin
        addr_t addr = aw.addr + addr_t'(i * WORD_BYTES);
        logic [1:0] resp = range_error(addr, 1'b0);
        if (resp != RESP_OKAY) b.resp = resp;
        mem[index_t'(addr>>WORD_SHIFT)] = merge(peek(addr), w.data[i], w.strb[i]);
      end
      if (wr_error_burst.exists(aw.number)) b.resp = wr_error_burst[aw.number];
      b.due = now + 64'(rand_range(b_lat_min, b_lat_max));
      write_resps.push_back(b);
    end
  endfunction

  // Pick the next R burst: the oldest of each ID, once due
  function automatic int pick_read();
    int candidates[$];
    bit seen[logic [ARID_W-1:0]];
    if (r_in_order) return (reads.size() != 0 && reads[0].due <= now) ? 0 : -1;
    if (read_is_locked) begin
      foreach (reads[i]) if (reads[i].serial == read_locked) return i;
    end
    foreach (reads[i]) begin
      if (!seen.exists(reads[i].id)) begin
        seen[reads[i].id] = 1'b1;
        if (reads[i].due <= now) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[rand_range(0, candidates.size()-1)];
  endfunction

  function automatic int pick_write_resp();
    int candidates[$];
    bit seen[logic [AWID_W-1:0]];
    foreach (write_resps[i]) begin
      if (!seen.exists(write_resps[i].id)) begin
        seen[write_resps[i].id] = 1'b1;
        if (write_resps[i].due <= now) candidates.push_back(i);
      end
      if (!b_out_of_order) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[rand_range(0, candidates.size()-1)];
  endfunction

  function automatic logic [1:0] read_resp(read_burst_t burst, addr_t addr);
    logic [1:0] resp = range_error(addr, 1'b1);
    if (rd_error_burst.exists(burst.number)) begin
      if (rd_error_beat[burst.number] < 0 || rd_error_beat[burst.number] == int'(burst.beat)) begin
        resp = rd_error_burst[burst.number];
      end
    end
    return resp;
  endfunction

  function automatic void drop_all();
    reads.delete();
    write_addrs.delete();
    write_datas.delete();
    write_current.data.delete();
    write_current.strb.delete();
    write_resps.delete();
    write_ids_open.delete();
    read_is_locked = 1'b0;
  endfunction

  // Settings from plusargs
  initial begin
    int unsigned value;
    longint unsigned seed;
    seed = 1;
    cycle_count = 0;
    protocol_errors = 0;
    read_serial = 0;
    read_locked = 0;
    read_is_locked = 1'b0;
    ar_number = 0;
    aw_number = 0;
    now = 0;
    reset_seen_q = 1'b0;
    clear_stats();
    if ($value$plusargs("seed=%d", value)) seed = 64'(value);
    rng_state = (seed * 64'h9E37_79B9_7F4A_7C15) ^ SEED_SALT ^ 64'h5851_F42D_4C95_7F2D;
    if ($value$plusargs("axi_rd_lat_min=%d", value)) rd_lat_min = value;
    if ($value$plusargs("axi_rd_lat_max=%d", value)) rd_lat_max = value;
    if ($value$plusargs("axi_b_lat_min=%d", value)) b_lat_min = value;
    if ($value$plusargs("axi_b_lat_max=%d", value)) b_lat_max = value;
    if ($value$plusargs("axi_r_stall=%d", value)) r_stall_pct = value;
    if ($value$plusargs("axi_ar_bp=%d", value)) ar_bp_pct = value;
    if ($value$plusargs("axi_aw_bp=%d", value)) aw_bp_pct = value;
    if ($value$plusargs("axi_w_bp=%d", value)) w_bp_pct = value;
    if ($value$plusargs("axi_interleave=%d", value)) r_interleave = value != 0;
    if ($value$plusargs("axi_r_in_order=%d", value)) r_in_order = value != 0;
    if ($value$plusargs("axi_b_ooo=%d", value)) b_out_of_order = value != 0;
    if ($value$plusargs("axi_check_awid=%d", value)) check_awid_unique = value != 0;
    if ($value$plusargs("axi_check_ready=%d", value)) check_ready_high = value != 0;
    set_read_latency(rd_lat_min, rd_lat_max);
    set_write_latency(b_lat_min, b_lat_max);
  end

  // Keep every handshake output low in reset
  assign m_axi_arready_o = rst_ni && arready_q;
  assign m_axi_awready_o = rst_ni && awready_q;
  assign m_axi_wready_o  = rst_ni && wready_q;
  assign m_axi_rvalid_o  = rst_ni && rvalid_q;
  assign m_axi_bvalid_o  = rst_ni && bvalid_q;

  // The first edge in reset is skipped, because a manager with a synchronous reset, or one whose
  // reset was low from time zero, has had no edge yet to clear its VALIDs.
  task automatic in_reset();
    // Check that the manager drives no VALID in reset
    if (reset_seen_q) begin
      if (m_axi_arvalid_i === 1'b1) breach("ARVALID asserted in reset");
      if (m_axi_awvalid_i === 1'b1) breach("AWVALID asserted in reset");
      if (m_axi_wvalid_i === 1'b1) breach("WVALID asserted in reset");
    end
    reset_seen_q <= 1'b1;

    // Forget everything in flight
    drop_all();
    arready_q     <= 1'b1;
    awready_q     <= 1'b1;
    wready_q      <= 1'b1;
    rvalid_q      <= 1'b0;
    bvalid_q      <= 1'b0;
    m_axi_rid_o   <= '0;
    m_axi_rdata_o <= '0;
    m_axi_rresp_o <= RESP_OKAY;
    m_axi_rlast_o <= 1'b0;
    m_axi_bid_o   <= '0;
    m_axi_bresp_o <= RESP_OKAY;
    prev_arvalid  <= 1'b0;
    prev_awvalid  <= 1'b0;
    prev_wvalid   <= 1'b0;
    prev_arready  <= 1'b0;
    prev_awready  <= 1'b0;
    prev_wready   <= 1'b0;
  endtask

  task automatic tick();
    logic [ARID_W+ADDR_W+8+3+2-1:0] ar_payload;
    logic [AWID_W+ADDR_W+8+3+2-1:0] aw_payload;
    logic [DATA_W+WORD_BYTES+1-1:0] w_payload;
    int pick;
    now++;
    cycle_count++;

    // Check that payloads hold until accepted
    ar_payload = {m_axi_arid_i, m_axi_araddr_i, m_axi_arlen_i, m_axi_arsize_i, m_axi_arburst_i};
    aw_payload = {m_axi_awid_i, m_axi_awaddr_i, m_axi_awlen_i, m_axi_awsize_i, m_axi_awburst_i};
    w_payload  = {m_axi_wdata_i, m_axi_wstrb_i, m_axi_wlast_i};
    if (prev_arvalid && !prev_arready) begin
      if (m_axi_arvalid_i !== 1'b1) breach("ARVALID dropped before ARREADY");
      else if (ar_payload !== prev_ar) breach("AR payload changed before ARREADY");
    end
    if (prev_awvalid && !prev_awready) begin
      if (m_axi_awvalid_i !== 1'b1) breach("AWVALID dropped before AWREADY");
      else if (aw_payload !== prev_aw) breach("AW payload changed before AWREADY");
    end
    if (prev_wvalid && !prev_wready) begin
      if (m_axi_wvalid_i !== 1'b1) breach("WVALID dropped before WREADY");
      else if (w_payload !== prev_w) breach("W payload changed before WREADY");
    end
    if ($isunknown({m_axi_arvalid_i, m_axi_awvalid_i, m_axi_wvalid_i})) begin
      breach("X on a VALID out of reset");
    end
    prev_arvalid <= m_axi_arvalid_i;
    prev_arready <= m_axi_arready_o;
    prev_ar      <= ar_payload;
    prev_awvalid <= m_axi_awvalid_i;
    prev_awready <= m_axi_awready_o;
    prev_aw      <= aw_payload;
    prev_wvalid  <= m_axi_wvalid_i;
    prev_wready  <= m_axi_wready_o;
    prev_w       <= w_payload;

    // Check that RREADY and BREADY stay high while responses are owed
    if (check_ready_high) begin
      if ((reads.size() != 0 || m_axi_rvalid_o) && m_axi_rready_i !== 1'b1) begin
        breach("RREADY low with reads outstanding");
      end
      if ((write_resps.size() != 0 || m_axi_bvalid_o) && m_axi_bready_i !== 1'b1) begin
        breach("BREADY low with writes outstanding");
      end
    end

    // Accept AR
    if (m_axi_arvalid_i && m_axi_arready_o) begin
      read_burst_t burst;
      check_burst("AR", m_axi_araddr_i, m_axi_arlen_i, m_axi_arsize_i, m_axi_arburst_i);
      burst.serial = read_serial++;
      burst.id = m_axi_arid_i;
      burst.addr = m_axi_araddr_i;
      burst.beats = int'(m_axi_arlen_i) + 1;
      burst.beat = 0;
      burst.due = now + 64'(rand_range(rd_lat_min, rd_lat_max));
      burst.number = ar_number++;
      reads.push_back(burst);
      ar_count++;
    end

    // Accept AW
    if (m_axi_awvalid_i && m_axi_awready_o) begin
      write_addr_t aw;
      check_burst("AW", m_axi_awaddr_i, m_axi_awlen_i, m_axi_awsize_i, m_axi_awburst_i);
      if (check_awid_unique && write_ids_open.exists(m_axi_awid_i)) begin
        breach($sformatf("second write outstanding on AWID %0d", m_axi_awid_i));
      end
      if (write_ids_open.exists(m_axi_awid_i)) write_ids_open[m_axi_awid_i]++;
      else write_ids_open[m_axi_awid_i] = 1;
      aw.id = m_axi_awid_i;
      aw.addr = m_axi_awaddr_i;
      aw.beats = int'(m_axi_awlen_i) + 1;
      aw.number = aw_number++;
      write_addrs.push_back(aw);
      aw_count++;
    end

    // Accept W
    if (m_axi_wvalid_i && m_axi_wready_o) begin
      write_current.data.push_back(m_axi_wdata_i);
      write_current.strb.push_back(m_axi_wstrb_i);
      w_beat_count++;
      if (m_axi_wlast_i) begin
        write_datas.push_back(write_current);
        write_current.data.delete();
        write_current.strb.delete();
      end else if (write_current.data.size() >= MAX_W_BEATS) begin
        breach("W burst runs past 256 beats without WLAST");
        write_current.data.delete();
        write_current.strb.delete();
      end
    end
    retire_writes();

    // Retire an accepted R beat
    if (m_axi_rvalid_o && m_axi_rready_i) begin
      r_beat_count++;
      foreach (reads[i]) begin
        if (reads[i].serial == read_locked) begin
          reads[i].beat++;
          if (reads[i].beat == reads[i].beats) begin
            reads.delete(i);
            read_is_locked = 1'b0;
          end else begin
            read_is_locked = !r_interleave;
          end
          break;
        end
      end
    end

    // Present the next R beat unless one is still waiting
    if (!(m_axi_rvalid_o && !m_axi_rready_i)) begin
      pick = rand_pct(r_stall_pct) ? -1 : pick_read();
      if (pick >= 0) begin
        addr_t addr = reads[pick].addr + addr_t'(reads[pick].beat * WORD_BYTES);
        read_locked = reads[pick].serial;
        rvalid_q <= 1'b1;
        m_axi_rid_o <= reads[pick].id;
        m_axi_rdata_o <= peek(addr);
        m_axi_rresp_o <= read_resp(reads[pick], addr);
        m_axi_rlast_o <= reads[pick].beat + 1 == reads[pick].beats;
      end else begin
        rvalid_q <= 1'b0;
      end
    end

    // Retire an accepted B
    if (m_axi_bvalid_o && m_axi_bready_i) begin
      b_count++;
      foreach (write_resps[i]) begin
        if (write_resps[i].id == m_axi_bid_o) begin
          write_resps.delete(i);
          break;
        end
      end
      if (write_ids_open.exists(m_axi_bid_o)) begin
        write_ids_open[m_axi_bid_o]--;
        if (write_ids_open[m_axi_bid_o] == 0) write_ids_open.delete(m_axi_bid_o);
      end
    end

    // Present the next B unless one is still waiting
    if (!(m_axi_bvalid_o && !m_axi_bready_i)) begin
      pick = pick_write_resp();
      if (pick >= 0) begin
        bvalid_q <= 1'b1;
        m_axi_bid_o    <= write_resps[pick].id;
        m_axi_bresp_o  <= write_resps[pick].resp;
      end else begin
        bvalid_q <= 1'b0;
      end
    end

    // Draw the ready signals for the next cycle
    arready_q <= !rand_pct(ar_bp_pct);
    awready_q <= !rand_pct(aw_bp_pct);
    wready_q  <= !rand_pct(w_bp_pct);
  endtask

  always @(posedge clk_i) begin
    if (!rst_ni) in_reset();
    else begin
      reset_seen_q <= 1'b0;
      tick();
    end
  end

endmodule
