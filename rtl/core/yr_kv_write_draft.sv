// KV write draft-row copies

`include "yr_assert.svh"

module yr_kv_write_draft
  import yr_pkg::*;
#(
    parameter int unsigned WINDOW = 5,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned ChunkRowsW = $clog2(BURST_ROWS),
    localparam int unsigned SlotW = SLOT_IN_PAGE_W
) (
    input logic clk_i,
    input logic rst_ni,

    input addr_t pool_base_i,

    // Draft rows whose pages are reserved and entered
    input  logic                   job_valid_i,
    output logic                   job_ready_o,
    input  seq_t                   job_seq_i,
    input  logic  [     SlotW-1:0] job_first_slot_i,
    input  logic  [NODE_CNT_W-1:0] job_nodes_i,
    input  addr_t                  job_key_i,
    input  addr_t                  job_value_i,
    input  page_t [    WINDOW-1:0] job_pages_i,

    // Written event
    output logic    report_valid_o,
    input  logic    report_ready_i,
    output seq_t    report_seq_o,
    output status_e report_status_o,

    // Copy chunks
    output logic                   chunk_valid_o,
    input  logic                   chunk_ready_i,
    output addr_t                  chunk_src_o,
    output addr_t                  chunk_dst_o,
    output logic  [ChunkRowsW-1:0] chunk_rows_m1_o,
    input  logic                   move_busy_i,
    input  logic                   move_error_i
);

  localparam int unsigned RowsW = SLOT_IN_PAGE_W + 1;
  localparam int unsigned PosW = NODE_CNT_W + 1;
  localparam int unsigned RowShift = $clog2(ROW_BYTES);

  typedef struct packed {
    seq_t                  seq;
    logic [SlotW-1:0]      first_slot;
    logic [NODE_CNT_W-1:0] nodes;
    addr_t                 key;
    addr_t                 value;
    page_t [WINDOW-1:0]    pages;
  } draft_job_t;

  typedef enum logic [1:0] {
    D_IDLE,
    D_RUN,
    D_DRAIN,
    D_REPORT
  } state_e;

  // Queue jobs so that a reservation never waits for an earlier job's copies
  draft_job_t queue_in;
  draft_job_t head;
  logic head_valid;
  logic head_pop;

  assign queue_in.seq = job_seq_i;
  assign queue_in.first_slot = job_first_slot_i;
  assign queue_in.nodes = job_nodes_i;
  assign queue_in.key = job_key_i;
  assign queue_in.value = job_value_i;
  assign queue_in.pages = job_pages_i;

  yr_fifo #(
      .T    (draft_job_t),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(job_valid_i),
      .push_i      (queue_in),
      .push_ready_o(job_ready_o),
      .pop_valid_o (head_valid),
      .pop_o       (head),
      .pop_ready_i (head_pop),
      .count_o     ()
  );

  state_e state_q;
  draft_job_t job_q;
  logic [NODE_CNT_W-1:0] done_q;
  logic err_q;
  logic [PosW-1:0] position;
  logic [RowsW-1:0] slot_room;
  logic [NODE_CNT_W-1:0] rows_left;
  logic [RowsW-1:0] run_rows;
  logic run_ready;
  logic run_idle;
  logic run_take;

  assign head_pop  = (state_q == D_IDLE) && head_valid;
  assign position  = PosW'(job_q.first_slot) + PosW'(done_q);
  assign slot_room = RowsW'(PAGE_TOKENS) - RowsW'(position[SlotW-1:0]);
  assign rows_left = job_q.nodes - done_q;
  assign run_rows  = (NODE_CNT_W'(slot_room) > rows_left) ? RowsW'(rows_left) : slot_room;
  assign run_take  = (state_q == D_RUN) && run_ready;

  // Page of the current row, chosen without indexing past the window
  page_t dst_page;

  always_comb begin
    dst_page = '0;
    for (int i = 0; i < WINDOW; i++) begin
      if (position[PosW-1:SlotW] == (PosW - SlotW)'(i)) dst_page = job_q.pages[i];
    end
  end

  // Copy the rows page by page
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= D_IDLE;
      done_q  <= '0;
      err_q   <= 1'b0;
    end else begin
      if (move_error_i) err_q <= 1'b1;
      unique case (state_q)
        D_IDLE: begin
          if (head_valid) begin
            state_q <= D_RUN;
            done_q  <= '0;
            err_q   <= 1'b0;
          end
        end
        D_RUN: begin
          if (run_take) begin
            done_q <= done_q + NODE_CNT_W'(run_rows);
            if (NODE_CNT_W'(run_rows) == rows_left) state_q <= D_DRAIN;
          end
        end
        D_DRAIN:  if (run_idle && !move_busy_i) state_q <= D_REPORT;
        D_REPORT: if (report_ready_i) state_q <= D_IDLE;
        default:  state_q <= D_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop) begin
      job_q <= head;
    end else if (run_take) begin
      job_q.key   <= job_q.key + (addr_t'(run_rows) << RowShift);
      job_q.value <= job_q.value + (addr_t'(run_rows) << RowShift);
    end
  end

  yr_kv_write_run u_run (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pool_base_i    (pool_base_i),
      .run_valid_i    (state_q == D_RUN),
      .run_ready_o    (run_ready),
      .run_src_pool_i (1'b0),
      .run_src_key_i  (job_q.key),
      .run_src_value_i(job_q.value),
      .run_src_page_i ('0),
      .run_src_slot_i ('0),
      .run_dst_page_i (dst_page),
      .run_dst_slot_i (position[SlotW-1:0]),
      .run_rows_i     (run_rows),
      .chunk_valid_o  (chunk_valid_o),
      .chunk_ready_i  (chunk_ready_i),
      .chunk_src_o    (chunk_src_o),
      .chunk_dst_o    (chunk_dst_o),
      .chunk_rows_m1_o(chunk_rows_m1_o),
      .idle_o         (run_idle)
  );

  assign report_valid_o = (state_q == D_REPORT);
  assign report_seq_o = job_q.seq;
  assign report_status_o = err_q ? ST_AXI_ERROR : ST_OK;

  // Checks
  `YR_ASSERT(a_nodes_range,
             job_valid_i |-> (job_nodes_i != '0 && job_nodes_i <= NODE_CNT_W'(MAX_NODES)))
  `YR_ASSERT(a_window_range, (state_q == D_RUN) |-> (PosW'(position[PosW-1:SlotW]) < PosW'(WINDOW)))
  `YR_ASSERT_STABLE(a_report_stable, report_valid_o, report_ready_i, {report_seq_o, report_status_o
                    })

endmodule
