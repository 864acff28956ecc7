// KV write page record

`include "yr_assert.svh"

module yr_kv_write_keep
  import yr_pkg::*;
#(
    parameter bit SCRATCH = 1'b0,
    parameter int unsigned WINDOW = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Pages taken by an APPEND, in block order
    input  logic                take_valid_i,
    input  logic  [BLOCK_W-1:0] take_index_i,
    input  page_t               take_page_i,
    input  logic                recall_valid_i,
    input  logic  [BLOCK_W-1:0] recall_index_i,
    output page_t               recall_page_o,

    // Draft pages of each tenant's TREE
    input  logic                 keep_valid_i,
    input  tenant_t              keep_tenant_i,
    input  seq_t                 keep_seq_i,
    input  page_t   [WINDOW-1:0] keep_pages_i,
    input  logic                 fetch_valid_i,
    input  tenant_t              fetch_tenant_i,
    input  seq_t                 fetch_seq_i,
    input  logic                 fetch_draft_i,
    output page_t   [WINDOW-1:0] fetch_pages_o
);

  localparam int unsigned RecordW = WINDOW * PAGE_W;

  if (!SCRATCH) begin : g_taken
    logic unused_draft;

    // Record every page at its block offset, read them back for an undo
    yr_ram_1p #(
        .WIDTH(PAGE_W),
        .DEPTH(MAX_SEQ_PAGES)
    ) u_pages (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (take_valid_i || recall_valid_i),
        .write_i(take_valid_i),
        .addr_i (take_valid_i ? take_index_i : recall_index_i),
        .wdata_i(take_page_i),
        .rdata_o(recall_page_o)
    );

    assign fetch_pages_o = '0;
    assign unused_draft = ^{keep_valid_i, keep_tenant_i, keep_seq_i, keep_pages_i, fetch_valid_i,
                            fetch_tenant_i, fetch_seq_i, fetch_draft_i};

    `YR_ASSERT_NEVER(a_one_access, take_valid_i && recall_valid_i)
  end else begin : g_draft
    logic unused_taken;
    logic [NUM_TENANTS-1:0] kept_q;
    seq_t [NUM_TENANTS-1:0] kept_seq_q;
    logic [RecordW-1:0] record;

    // Record the pages of a draft reservation, fetch them for the release
    yr_ram_1r1w #(
        .WIDTH(RecordW),
        .DEPTH(NUM_TENANTS)
    ) u_record (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .write_i(keep_valid_i),
        .waddr_i(keep_tenant_i),
        .wdata_i(keep_pages_i),
        .read_i (fetch_valid_i),
        .raddr_i(fetch_tenant_i),
        .rdata_o(record)
    );

    assign fetch_pages_o = record;
    assign recall_page_o = '0;
    assign unused_taken  = ^{take_valid_i, take_index_i, take_page_i, recall_valid_i,
                             recall_index_i};

    // Track which record belongs to which sequence
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        kept_q <= '0;
      end else if (keep_valid_i) begin
        kept_q[keep_tenant_i] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (keep_valid_i) kept_seq_q[keep_tenant_i] <= keep_seq_i;
    end

    `YR_ASSERT_NEVER(a_one_access, keep_valid_i && fetch_valid_i)
    `YR_ASSERT_NEVER(a_fetch_kept,
                     fetch_valid_i && fetch_draft_i &&
                     !(kept_q[fetch_tenant_i] && (kept_seq_q[fetch_tenant_i] == fetch_seq_i)))
  end

endmodule
