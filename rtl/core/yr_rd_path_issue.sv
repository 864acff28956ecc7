// Read tag issue and AR channel

// The assertions sample rst_ni synchronously in their disable clause
/* verilator lint_off SYNCASYNCNET */
module yr_rd_path_issue
  import yr_pkg::*;
#(
    localparam int unsigned TagW = $clog2(NUM_RD_TAGS),
    localparam int unsigned ClientW = $clog2(NUM_RD_CLIENTS),
    localparam int unsigned TagCountW = $clog2(NUM_RD_TAGS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic          [NUM_RD_CLIENTS-1:0] req_valid_i,
    input  rd_req_t       [NUM_RD_CLIENTS-1:0] req_i,
    input  access_sel_t   [NUM_RD_CLIENTS-1:0] req_sel_i,
    output logic          [NUM_RD_CLIENTS-1:0] req_ready_o,
    input  logic                               hold_i,
    input  logic                               stream_held_i,
    input  ctx_t                               stream_ctx_i,
    input  logic          [  NUM_CONTEXTS-1:0] loading_i,
    input  axi_attr_cfg_t                      attr_cfg_i,
    output logic          [     TagCountW-1:0] stream_tags_o,

    output logic                   grant_valid_o,
    output logic [       TagW-1:0] grant_tag_o,
    output logic [    ClientW-1:0] grant_client_o,
    output logic [NUM_RD_TAGS-1:0] tag_busy_o,
    output logic [    BEATS_W-1:0] tag_beats_m1_o[NUM_RD_TAGS],
    output logic [NUM_RD_TAGS-1:0] tag_held_o,

    input logic            free_valid_i,
    input logic [TagW-1:0] free_tag_i,

    output logic                   m_axi_arvalid_o,
    input  logic                   m_axi_arready_i,
    output logic [  AXI_RID_W-1:0] m_axi_arid_o,
    output logic [ AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [  AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [            2:0] m_axi_arsize_o,
    output logic [            1:0] m_axi_arburst_o,
    output logic [ AXI_PROT_W-1:0] m_axi_arprot_o,
    output logic [AXI_CACHE_W-1:0] m_axi_arcache_o,
    output logic [  AXI_QOS_W-1:0] m_axi_arqos_o
);
  `include "yr_assert.svh"

  localparam int unsigned BoundaryBytes = 4096;
  localparam int unsigned BoundaryW = $clog2(BoundaryBytes);
  localparam int unsigned BeatShift = $clog2(BEAT_BYTES);
  localparam int unsigned CreditMax = 2 * MAX_BURST_BEATS;
  localparam int unsigned CreditW = $clog2(CreditMax + 1);
  localparam int unsigned DescTag = RD_DESC_TAG;

  typedef struct packed {
    logic [TagW-1:0]    tag;
    addr_t              addr;
    logic [BEATS_W-1:0] beats_m1;
    access_sel_t        sel;
  } ar_t;

  logic active_q;
  logic [NUM_RD_TAGS-1:0] free_q;
  logic [NUM_RD_TAGS-1:0] stream_owned_q;
  logic [BEATS_W-1:0] beats_m1_q[NUM_RD_TAGS];
  logic [TagCountW-1:0] stream_tags_q;
  logic stream_turn_q;
  logic [CreditW-1:0] credit_q;

  logic ar_valid_q;
  ar_t ar_q;
  logic skid_valid_q;
  ar_t skid_q;

  logic [TagW-1:0] new_tag;
  logic [TagW-1:0] shared_tag;
  logic [NUM_RD_TAGS-1:0] shared_free;
  logic any_free;
  logic can_accept;
  logic shared_accept;
  logic desc_first;
  logic [TagCountW-1:0] stream_limit;
  logic stream_eligible;
  logic stream_paced;
  logic [CreditW-1:0] credit_gain;
  logic [CreditW-1:0] credit_cost;
  logic [NUM_RD_CLIENTS-1:0] other_valid;
  logic [NUM_RD_CLIENTS-1:0] other_grant;
  logic pick_stream;
  logic [NUM_RD_CLIENTS-1:0] grant;
  logic granted;
  logic [ClientW-1:0] grant_client;
  rd_req_t grant_req;
  access_sel_t grant_sel;
  ar_t new_ar;
  logic out_free;

  // Find the lowest free tag outside the descriptor's own
  always_comb begin
    shared_free = free_q;
    shared_free[DescTag] = 1'b0;
    shared_tag = '0;
    for (int t = NUM_RD_TAGS - 1; t >= 0; t--) begin
      if (shared_free[t]) shared_tag = TagW'(t);
    end
  end
  assign any_free = |free_q;
  assign can_accept = active_q && any_free && !skid_valid_q;
  assign shared_accept = active_q && (shared_free != '0) && !skid_valid_q;

  // Take the kept tag for a descriptor fetch while it is free, so that the fetch leaves the shared
  // tags to the other clients
  assign new_tag = (grant[RD_DESC] && free_q[DescTag]) ? TagW'(DescTag) : shared_tag;

  // Choose between the stream and the fixed-priority clients
  // Keep the stream to fewer tags while a first page waits for its rows, because the stream's
  // later bursts cannot deliver before it and would only keep tags from the setup
  assign stream_limit = (tag_held_o != '0) ? TagCountW'(STREAM_TAGS_LOADING) :
                        hold_i ? TagCountW'(STREAM_TAGS_HELD) : TagCountW'(STREAM_TAGS_MAX);
  assign stream_eligible = req_valid_i[RD_STREAM] && (stream_tags_q < stream_limit);
  assign stream_paced = stream_eligible && (credit_q >= CreditW'(MAX_BURST_BEATS));

  always_comb begin
    other_valid = req_valid_i;
    other_valid[RD_STREAM] = 1'b0;
    other_valid[RD_DESC] = 1'b0;
    other_grant = '0;
    for (int c = NUM_RD_CLIENTS - 1; c >= 0; c--) begin
      if (other_valid[c]) other_grant = NUM_RD_CLIENTS'(1) << c;
    end
  end

  // A grant to another client while the stream waits gives the stream the next grant, so that
  // neither side can starve the other. The setup of a new job goes first, because its start
  // waits for these reads and the stream waits for the new job only once.
  logic setup_first;

  assign setup_first = req_valid_i[RD_SETUP] && req_sel_i[RD_SETUP].urgent;
  assign pick_stream = stream_paced && (other_valid == '0 || (stream_turn_q && !setup_first));

  // Rank descriptor fetches above every client, the stream's turn included, which it keeps
  assign desc_first = req_valid_i[RD_DESC] && can_accept;

  always_comb begin
    grant = '0;
    if (desc_first) begin
      grant = NUM_RD_CLIENTS'(1) << RD_DESC;
    end else if (shared_accept) begin
      grant = pick_stream ? NUM_RD_CLIENTS'(1) << RD_STREAM : other_grant;
    end
  end
  assign granted = |grant;
  assign req_ready_o = grant;

  always_comb begin
    grant_client = '0;
    grant_req = '0;
    grant_sel = '0;
    for (int c = 0; c < NUM_RD_CLIENTS; c++) begin
      grant_client |= grant[c] ? ClientW'(c) : '0;
      grant_req |= grant[c] ? req_i[c] : '0;
      grant_sel |= grant[c] ? req_sel_i[c] : '0;
    end
  end

  // Track tags and the stream's share
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      free_q <= '1;
      stream_owned_q <= '0;
      stream_tags_q <= '0;
      stream_turn_q <= 1'b0;
    end else begin
      active_q <= 1'b1;

      if (free_valid_i) free_q[free_tag_i] <= 1'b1;
      if (granted) begin
        free_q[new_tag] <= 1'b0;
        stream_owned_q[new_tag] <= grant[RD_STREAM];
      end

      case ({
        grant[RD_STREAM], free_valid_i && stream_owned_q[free_tag_i]
      })
        2'b10:   stream_tags_q <= stream_tags_q + 1'b1;
        2'b01:   stream_tags_q <= stream_tags_q - 1'b1;
        default: ;
      endcase

      if (grant[RD_STREAM]) begin
        stream_turn_q <= 1'b0;
      end else if (granted && stream_paced) begin
        stream_turn_q <= 1'b1;
      end else if (!stream_paced) begin
        stream_turn_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (granted) beats_m1_q[new_tag] <= grant_req.beats_m1;
  end

  // Note the stream bursts of a first page whose context is still loading. Their words stay in the
  // buffer until the rows are written, because the QK array holds the page's ticket until then
  // and a word waiting at the shared output would block the setup's own words.
  logic [NUM_RD_TAGS-1:0] held_q;
  ctx_t [NUM_RD_TAGS-1:0] held_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (granted) begin
      held_q[new_tag] <= grant[RD_STREAM] && stream_held_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (granted) held_ctx_q[new_tag] <= stream_ctx_i;
  end

  always_comb begin
    for (int t = 0; t < NUM_RD_TAGS; t++) begin
      tag_held_o[t] = held_q[t] && !free_q[t] && loading_i[held_ctx_q[t]];
    end
  end

  // Pace the stream at one beat per cycle once its first pair is out. Bursts issued together fall
  // due together, a memory that interleaves all due bursts then finishes them together, and their
  // tags free together, which leaves a gap on the R channel before the next clump falls due.
  assign credit_gain = CreditW'(credit_q != CreditW'(CreditMax));
  assign credit_cost = grant[RD_STREAM] ? CreditW'(req_i[RD_STREAM].beats_m1) + 1'b1 : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(CreditMax);
    end else begin
      credit_q <= credit_q + credit_gain - credit_cost;
    end
  end

  // Register AR with a skid entry behind it
  assign new_ar.tag = new_tag;
  assign new_ar.addr = grant_req.addr;
  assign new_ar.beats_m1 = grant_req.beats_m1;
  assign new_ar.sel = grant_sel;
  assign out_free = !ar_valid_q || m_axi_arready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q   <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      ar_valid_q   <= skid_valid_q || granted;
      skid_valid_q <= 1'b0;
    end else if (granted) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      ar_q <= skid_valid_q ? skid_q : new_ar;
    end else if (granted) begin
      skid_q <= new_ar;
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o = AXI_RID_W'(ar_q.tag);
  assign m_axi_araddr_o = ar_q.addr;
  assign m_axi_arlen_o = AXI_LEN_W'(ar_q.beats_m1);
  assign m_axi_arsize_o = AXI_SIZE_32B;
  assign m_axi_arburst_o = AXI_BURST_INCR;

  yr_axi_attr u_attr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cfg_i  (attr_cfg_i),
      .valid_i(ar_valid_q),
      .ready_i(m_axi_arready_i),
      .sel_i  (ar_q.sel),
      .prot_o (m_axi_arprot_o),
      .cache_o(m_axi_arcache_o),
      .qos_o  (m_axi_arqos_o)
  );

  assign grant_valid_o = granted;
  assign grant_tag_o = new_tag;
  assign grant_client_o = grant_client;
  assign tag_busy_o = ~free_q;
  assign tag_beats_m1_o = beats_m1_q;
  assign stream_tags_o = stream_tags_q;

  function automatic logic within_boundary(logic [BoundaryW-1:0] offset,
                                           logic [BEATS_W-1:0] beats_m1);
    return int'(offset) + (int'(beats_m1) + 1) * BEAT_BYTES <= BoundaryBytes;
  endfunction

  // Requests
  for (genvar c = 0; c < NUM_RD_CLIENTS; c++) begin : g_req_check
    `YR_ASSERT_KNOWN(req_valid_known_a, req_valid_i[c])
    `YR_ASSERT_STABLE(req_stable_a, req_valid_i[c], req_ready_o[c], {req_i[c], req_sel_i[c]})
    `YR_ASSERT(req_aligned_a, req_valid_i[c] |-> req_i[c].addr[BeatShift-1:0] == '0)
    `YR_ASSERT(req_boundary_a,
               req_valid_i[c] |-> within_boundary(req_i[c].addr[BoundaryW-1:0], req_i[c].beats_m1))
  end

  // Tag accounting
  `YR_ASSERT_NEVER(free_of_free_tag_a, free_valid_i && free_q[free_tag_i])
  `YR_ASSERT_NEVER(grant_without_tag_a, granted && !free_q[new_tag])
  `YR_ASSERT(stream_count_a, stream_tags_q == TagCountW'($countones(stream_owned_q & ~free_q)))
  `YR_ASSERT(stream_tags_max_a, stream_tags_q <= TagCountW'(STREAM_TAGS_MAX))
  `YR_ASSERT_NEVER(stream_over_limit_a, grant[RD_STREAM] && stream_tags_q >= stream_limit)
  `YR_ASSERT_NEVER(stream_unpaced_a, grant[RD_STREAM] && credit_q < CreditW'(MAX_BURST_BEATS))
  `YR_ASSERT(credit_max_a, credit_q <= CreditW'(CreditMax))

`ifndef SYNTHESIS
  // Check that every V burst of the stream matches its K burst
  logic stream_v_next_q;
  logic [BEATS_W-1:0] stream_k_beats_m1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_v_next_q <= 1'b0;
    end else if (grant[RD_STREAM]) begin
      stream_v_next_q <= !stream_v_next_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant[RD_STREAM] && !stream_v_next_q) stream_k_beats_m1_q <= grant_req.beats_m1;
  end

  `YR_ASSERT(stream_pair_length_a,
             grant[RD_STREAM] && stream_v_next_q |-> grant_req.beats_m1 == stream_k_beats_m1_q)
`endif
  `YR_ASSERT(one_grant_a, $onehot0(grant))

  // Kept descriptor tag
  `YR_ASSERT_NEVER(kept_tag_taken_a, granted && !grant[RD_DESC] && new_tag == TagW'(DescTag))
  `YR_ASSERT(desc_gets_kept_tag_a,
             req_valid_i[RD_DESC] && free_q[DescTag] && active_q && !skid_valid_q
             |-> req_ready_o[RD_DESC] && new_tag == TagW'(DescTag))
  `YR_ASSERT_NEVER(desc_passed_over_a, req_valid_i[RD_DESC] && granted && !grant[RD_DESC])

  // AR channel
  `YR_ASSERT_STABLE(ar_stable_a, m_axi_arvalid_o, m_axi_arready_i, {
                    m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arprot_o, m_axi_arcache_o,
                    m_axi_arqos_o})
  `YR_ASSERT(ar_boundary_a, m_axi_arvalid_o |-> within_boundary(ar_q.addr[BoundaryW-1:0],
                                                                ar_q.beats_m1))
  `YR_ASSERT(ar_tag_busy_a, m_axi_arvalid_o |-> !free_q[ar_q.tag])
  `YR_ASSERT_NEVER(skid_overrun_a, granted && skid_valid_q)

endmodule
