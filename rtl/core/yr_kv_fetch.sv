// KV fetch: page gather, owner check, page tickets and the read path

`include "yr_assert.svh"

module yr_kv_fetch
  import yr_pkg::*;
#(
    parameter int unsigned PAGE_QUEUE = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings
    input addr_t         pool_base_i,
    input axi_attr_cfg_t attr_cfg_i,

    // Stream pages from the scheduler
    input  logic                                   page_valid_i,
    input  page_req_t                              page_i,
    output logic                                   page_ready_o,
    output logic                                   page_fail_valid_o,
    output page_fail_t                             page_fail_o,
    input  logic                                   hold_i,
    input  logic                  [NUM_CONTEXTS-1:0] loading_i,
    output logic       [$clog2(NUM_RD_TAGS+1)-1:0] stream_tags_o,

    // Tickets and words to the arrays
    output logic     ticket_valid_o,
    output ticket_t  ticket_o,
    input  logic     ticket_ready_i,
    output logic     word_valid_o,
    output rd_word_t word_o,
    output logic     word_is_v_o,
    input  logic     word_ready_i,

    // Block-table cache
    output logic    bt_req_valid_o,
    output bt_req_t bt_req_o,
    input  logic    bt_req_ready_i,
    input  logic    bt_rsp_valid_i,
    input  bt_rsp_t bt_rsp_i,
    output logic    bt_rsp_ready_o,

    // Owner reads
    output logic       cnt_valid_o,
    output count_req_t cnt_req_o,
    input  logic       cnt_ready_i,
    input  logic       cnt_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // An owner read needs only the owner
    input  count_rsp_t cnt_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       cnt_rsp_ready_o,

    // Other read clients, indexed by rd_client_e (the stream entry is unused)
    input  logic        [NUM_RD_CLIENTS-1:0] rd_req_valid_i,
    input  rd_req_t     [NUM_RD_CLIENTS-1:0] rd_req_i,
    input  access_sel_t [NUM_RD_CLIENTS-1:0] rd_req_sel_i,
    output logic        [NUM_RD_CLIENTS-1:0] rd_req_ready_o,
    output rd_word_t                         rd_word_o,
    output logic        [NUM_RD_CLIENTS-1:0] rd_word_valid_o,
    input  logic        [NUM_RD_CLIENTS-1:0] rd_word_ready_i,

    // AXI4 read channels
    output logic                   m_axi_arvalid_o,
    input  logic                   m_axi_arready_i,
    output logic [  AXI_RID_W-1:0] m_axi_arid_o,
    output logic [ AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [  AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [            2:0] m_axi_arsize_o,
    output logic [            1:0] m_axi_arburst_o,
    output logic [ AXI_PROT_W-1:0] m_axi_arprot_o,
    output logic [AXI_CACHE_W-1:0] m_axi_arcache_o,
    output logic [  AXI_QOS_W-1:0] m_axi_arqos_o,
    input  logic                   m_axi_rvalid_i,
    output logic                   m_axi_rready_o,
    input  logic [  AXI_RID_W-1:0] m_axi_rid_i,
    input  logic [ AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [            1:0] m_axi_rresp_i,
    input  logic                   m_axi_rlast_i
);

  localparam int unsigned TOKENS_PER_BURST = MAX_BURST_BEATS / (ROW_BYTES / BEAT_BYTES);

  typedef struct packed {
    ticket_t ticket;
    addr_t   key_addr;
    addr_t   value_addr;
  } resolved_t;

  typedef enum logic [2:0] {
    RES_IDLE,
    RES_TABLE,
    RES_TABLE_WAIT,
    RES_OWNER,
    RES_OWNER_WAIT,
    RES_PUSH,
    RES_FAIL
  } res_state_e;

  // Resolve one page at a time
  res_state_e res_state_q;
  page_req_t page_q;
  page_t phys_q;
  status_e fail_status_q;
  resolved_t resolved;
  logic resolved_ready;

  assign page_ready_o = (res_state_q == RES_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_state_q   <= RES_IDLE;
      fail_status_q <= ST_OK;
    end else begin
      unique case (res_state_q)
        RES_IDLE: begin
          if (page_valid_i) begin
            res_state_q <= page_i.tree ? RES_PUSH : RES_TABLE;
          end
        end
        RES_TABLE: if (bt_req_ready_i) res_state_q <= RES_TABLE_WAIT;
        RES_TABLE_WAIT: begin
          if (bt_rsp_valid_i) begin
            if (bt_rsp_i.err) begin
              fail_status_q <= ST_AXI_ERROR;
              res_state_q   <= RES_FAIL;
            end else begin
              res_state_q <= RES_OWNER;
            end
          end
        end
        RES_OWNER: if (cnt_ready_i) res_state_q <= RES_OWNER_WAIT;
        RES_OWNER_WAIT: begin
          if (cnt_rsp_valid_i) begin
            if (cnt_rsp_i.owner != page_q.tenant) begin
              fail_status_q <= ST_FOREIGN_SEQUENCE;
              res_state_q   <= RES_FAIL;
            end else begin
              res_state_q <= RES_PUSH;
            end
          end
        end
        RES_PUSH:  if (resolved_ready) res_state_q <= RES_IDLE;
        RES_FAIL:  res_state_q <= RES_IDLE;
        default:   res_state_q <= RES_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_state_q == RES_IDLE && page_valid_i) begin
      page_q <= page_i;
    end
    if (res_state_q == RES_TABLE_WAIT && bt_rsp_valid_i) begin
      phys_q <= bt_rsp_i.page;
    end
  end

  assign bt_req_valid_o = (res_state_q == RES_TABLE);
  always_comb begin
    bt_req_o = '0;
    bt_req_o.seq = page_q.seq;
    bt_req_o.slot = page_q.slot;
    bt_req_o.block = page_q.block;
  end
  assign bt_rsp_ready_o = (res_state_q == RES_TABLE_WAIT);

  assign cnt_valid_o = (res_state_q == RES_OWNER);
  assign cnt_req_o = '{op: CNT_READ, page: phys_q};
  assign cnt_rsp_ready_o = (res_state_q == RES_OWNER_WAIT);

  assign page_fail_valid_o = (res_state_q == RES_FAIL);
  assign page_fail_o = '{ctx: page_q.ctx, status: fail_status_q};

  // Address of the K and V rows of the page
  addr_t page_base;
  assign page_base = pool_base_i + (addr_t'(phys_q) << 13);

  always_comb begin
    resolved.ticket.ctx = page_q.ctx;
    resolved.ticket.tenant = page_q.tenant;
    resolved.ticket.rows_m1 = page_q.rows_m1;
    resolved.ticket.tokens = page_q.tokens;
    resolved.ticket.tree = page_q.tree;
    resolved.ticket.node_base = page_q.node_base;
    resolved.ticket.first = page_q.first;
    resolved.ticket.last = page_q.last;
    resolved.key_addr = page_q.tree ? page_q.key_addr : page_base;
    resolved.value_addr = page_q.tree ? page_q.value_addr : page_base + addr_t'(KV_HALF_BYTES);
  end

  // Pages ready to issue
  logic issue_valid;
  resolved_t issue_page;
  logic issue_pop;

  yr_fifo #(
      .T    (resolved_t),
      .DEPTH(PAGE_QUEUE)
  ) u_pages (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(res_state_q == RES_PUSH),
      .push_i      (resolved),
      .push_ready_o(resolved_ready),
      .pop_valid_o (issue_valid),
      .pop_o       (issue_page),
      .pop_ready_i (issue_pop),
      .count_o     ()
  );

  // Issue the ticket, then K and V bursts of up to eight rows each
  typedef enum logic [1:0] {
    ISS_TICKET,
    ISS_KEY,
    ISS_VALUE
  } iss_state_e;

  iss_state_e iss_state_q;
  logic [4:0] issued_q;
  logic [4:0] burst_tokens;
  logic ticket_room;
  logic stream_valid;
  rd_req_t stream_req;
  logic stream_ready;
  logic [4:0] tokens_left;

  assign tokens_left  = issue_page.ticket.tokens - issued_q;
  assign burst_tokens = (tokens_left > 5'(TOKENS_PER_BURST)) ? 5'(TOKENS_PER_BURST) : tokens_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_state_q <= ISS_TICKET;
      issued_q <= '0;
    end else begin
      unique case (iss_state_q)
        ISS_TICKET: begin
          if (issue_valid && ticket_room) begin
            issued_q <= '0;
            iss_state_q <= ISS_KEY;
          end
        end
        ISS_KEY: if (stream_ready) iss_state_q <= ISS_VALUE;
        ISS_VALUE: begin
          if (stream_ready) begin
            issued_q <= issued_q + burst_tokens;
            iss_state_q <= (issued_q + burst_tokens >= issue_page.ticket.tokens) ? ISS_TICKET :
                                                                                  ISS_KEY;
          end
        end
        default: iss_state_q <= ISS_TICKET;
      endcase
    end
  end

  // Queue tickets so that later pages can be read while the arrays work
  yr_fifo #(
      .T    (ticket_t),
      .DEPTH(PAGE_QUEUE)
  ) u_tickets (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(iss_state_q == ISS_TICKET && issue_valid && ticket_room),
      .push_i      (issue_page.ticket),
      .push_ready_o(ticket_room),
      .pop_valid_o (ticket_valid_o),
      .pop_o       (ticket_o),
      .pop_ready_i (ticket_ready_i),
      .count_o     ()
  );

  assign issue_pop = (iss_state_q == ISS_VALUE) && stream_ready &&
                     (issued_q + burst_tokens >= issue_page.ticket.tokens);

  assign stream_valid = (iss_state_q == ISS_KEY) || (iss_state_q == ISS_VALUE);
  always_comb begin
    addr_t row_offset;
    row_offset = addr_t'(issued_q) << 8;
    stream_req.addr = ((iss_state_q == ISS_VALUE) ? issue_page.value_addr : issue_page.key_addr) +
                      row_offset;
    stream_req.beats_m1 = BEATS_W'({burst_tokens, 3'b000} - 8'd1);
  end

  // Read path for every client
  logic [NUM_RD_CLIENTS-1:0] path_req_valid;
  rd_req_t [NUM_RD_CLIENTS-1:0] path_req;
  access_sel_t [NUM_RD_CLIENTS-1:0] path_sel;
  logic [NUM_RD_CLIENTS-1:0] path_req_ready;
  logic [NUM_RD_CLIENTS-1:0] path_word_valid;
  logic [NUM_RD_CLIENTS-1:0] path_word_ready;
  rd_word_t path_word;
  logic path_is_v;

  always_comb begin
    path_req_valid = rd_req_valid_i;
    path_req = rd_req_i;
    path_req_valid[RD_STREAM] = stream_valid;
    path_req[RD_STREAM] = stream_req;
    path_sel = rd_req_sel_i;
    path_sel[RD_STREAM] = '{kind: ACCESS_OPERAND, urgent: 1'b0};
    path_word_ready = rd_word_ready_i;
    path_word_ready[RD_STREAM] = word_ready_i;
  end

  assign stream_ready = path_req_ready[RD_STREAM];

  yr_rd_path u_rd_path (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (path_req_valid),
      .req_i          (path_req),
      .req_sel_i      (path_sel),
      .req_ready_o    (path_req_ready),
      .word_o         (path_word),
      .stream_is_v_o  (path_is_v),
      .word_valid_o   (path_word_valid),
      .word_ready_i   (path_word_ready),
      .hold_i         (hold_i),
      .stream_held_i  (loading_i[issue_page.ticket.ctx]),
      .stream_ctx_i   (issue_page.ticket.ctx),
      .loading_i      (loading_i),
      .stream_tags_o  (stream_tags_o),
      .attr_cfg_i     (attr_cfg_i),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arqos_o  (m_axi_arqos_o),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i)
  );

  always_comb begin
    rd_req_ready_o = path_req_ready;
    rd_req_ready_o[RD_STREAM] = 1'b0;
    rd_word_valid_o = path_word_valid;
    rd_word_valid_o[RD_STREAM] = 1'b0;
  end

  assign rd_word_o = path_word;
  assign word_valid_o = path_word_valid[RD_STREAM];
  assign word_o = path_word;
  assign word_is_v_o = path_is_v;

  // Checks
  `YR_ASSERT_STABLE(a_stream_stable, stream_valid, stream_ready, stream_req)
  `YR_ASSERT(
      a_tokens_in_page,
      issue_valid |-> (issue_page.ticket.tokens != '0 && issue_page.ticket.tokens <= 5'(PAGE_TOKENS)))
  `YR_ASSERT(a_page_stable, (page_valid_i && !page_ready_o) |=> page_valid_i)

endmodule
