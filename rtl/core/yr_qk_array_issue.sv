// QK word intake and row issue

module yr_qk_array_issue
  import yr_pkg::*;
#(
    parameter int unsigned GROUP_CYCLES = 32,
    parameter int unsigned OUT_ROWS = OUT_BUF_ROWS
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    ticket_valid_i,
    input  ticket_t ticket_i,
    output logic    ticket_ready_o,

    input logic [NUM_CONTEXTS-1:0] loading_i,
    input ctx_t                    release_ctx_i,
    input logic [    MAX_ROWS-1:0] release_stat_i,
    input logic [    MAX_ROWS-1:0] release_acc_i,

    input  logic     word_valid_i,
    input  rd_word_t word_i,
    input  logic     word_is_v_i,
    output logic     word_ready_o,

    input  logic     fin_valid_i,
    input  fin_req_t fin_i,
    output logic     fin_ready_o,

    output logic                    k_word_valid_o,
    output logic [GROUP_WORD_W-1:0] k_word_index_o,
    input  logic                    k_copy_i,

    output logic    v_word_valid_o,
    output v_word_t v_word_o,
    input  logic    v_release_valid_i,
    input  logic    v_release_slot_i,

    output logic     fin_job_valid_o,
    output fin_req_t fin_job_o,
    input  logic     out_credit_i,

    output logic      issue_valid_o,
    output qk_issue_t issue_o,

    output logic    busy_valid_o,
    output tenant_t busy_tenant_o
);
  `include "yr_assert.svh"

  localparam int unsigned SinceW = $clog2(GROUP_CYCLES + 1);
  localparam int unsigned CreditW = $clog2(OUT_ROWS + 1);
  localparam logic [SinceW-1:0] SinceFull = SinceW'(GROUP_CYCLES);
  localparam logic [CreditW-1:0] CreditFull = CreditW'(OUT_ROWS);

  // Page being received
  ticket_t page_q;
  logic page_active_q;
  logic [PAGE_GROUP_W-1:0] group_q;
  logic v_phase_q;
  logic [GROUP_WORD_W-1:0] word_q;
  logic page_err_q;

  // Buffers
  logic k_busy_q;
  logic [1:0] v_busy_q;
  logic v_slot_q;
  logic desc_valid_q;
  group_desc_t desc_q;

  // Issue state
  logic phase_q;
  logic [SinceW-1:0] since_q;
  logic pass_active_q;
  logic pass_fin_q;
  group_desc_t pass_q;
  row_idx_t row_q;
  logic [CreditW-1:0] credit_q;

  logic [PAGE_TOKEN_CNT_W-1:0] remaining;
  logic [PAGE_TOKEN_CNT_W-1:0] group_tokens;
  logic [GROUP_WORD_W-1:0] last_word;
  logic last_group;
  logic [GROUP_TOKENS-1:0] token_mask;
  logic k_ok;
  logic v_ok;
  logic word_fire;
  logic ticket_fire;
  logic group_done;
  logic unused_last;

  logic start;
  logic start_fin;
  logic cur_fin;
  group_desc_t cur;
  row_idx_t cur_row;
  logic credit_ok;
  logic issue;
  logic credit_take;
  logic run_q;

  // Hold the ports off in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Size of the group being received
  assign remaining = page_q.tokens - {group_q, 2'b00};
  assign last_group = remaining <= PAGE_TOKEN_CNT_W'(GROUP_TOKENS);
  assign group_tokens = last_group ? remaining : PAGE_TOKEN_CNT_W'(GROUP_TOKENS);
  assign last_word = GROUP_WORD_W'({group_tokens, 1'b0} - 1'b1);

  always_comb begin
    for (int j = 0; j < GROUP_TOKENS; j++) begin
      token_mask[j] = PAGE_TOKEN_CNT_W'(j) < group_tokens;
    end
  end

  // Accept tickets and words. A ticket waits while its context is still being loaded, because
  // until then the context can hold the query and mask rows of the job it was taken from.
  assign ticket_ready_o = run_q && !page_active_q && !loading_i[ticket_i.ctx];
  assign ticket_fire = ticket_valid_i && ticket_ready_o;

  assign k_ok = (word_q != '0) || !k_busy_q;
  assign v_ok = (word_q != '0) || !v_busy_q[v_slot_q];
  assign word_ready_o = page_active_q && (v_phase_q ? v_ok : k_ok);
  assign word_fire = word_valid_i && word_ready_o;
  assign group_done = word_fire && v_phase_q && (word_q == last_word);

  assign k_word_valid_o = word_fire && !v_phase_q;
  assign k_word_index_o = word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_active_q <= 1'b0;
      group_q <= '0;
      v_phase_q <= 1'b0;
      word_q <= '0;
      page_err_q <= 1'b0;
    end else if (ticket_fire) begin
      page_active_q <= 1'b1;
      group_q <= '0;
      v_phase_q <= 1'b0;
      word_q <= '0;
      page_err_q <= 1'b0;
    end else if (word_fire) begin
      page_err_q <= page_err_q || word_i.err;
      if (word_q == last_word) begin
        word_q <= '0;
        v_phase_q <= !v_phase_q;
        if (v_phase_q) begin
          group_q <= group_q + 1'b1;
          page_active_q <= !last_group;
        end
      end else begin
        word_q <= word_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ticket_fire) begin
      page_q <= ticket_i;
    end
  end

  // Ignore the job's last-page flag, which the arrays do not need
  assign unused_last = page_q.last;

  // Track the K load buffer and the two V load slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_busy_q <= 1'b0;
      v_busy_q <= '0;
      v_slot_q <= 1'b0;
    end else begin
      if (word_fire && !v_phase_q && (word_q == '0)) begin
        k_busy_q <= 1'b1;
      end else if (k_copy_i) begin
        k_busy_q <= 1'b0;
      end
      for (int s = 0; s < 2; s++) begin
        if (word_fire && v_phase_q && (word_q == '0) && (v_slot_q == 1'(s))) begin
          v_busy_q[s] <= 1'b1;
        end else if (v_release_valid_i && (v_release_slot_i == 1'(s))) begin
          v_busy_q[s] <= 1'b0;
        end
      end
      if (group_done) begin
        v_slot_q <= !v_slot_q;
      end
    end
  end

  // Forward V words to the PV load slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_word_valid_o <= 1'b0;
    end else begin
      v_word_valid_o <= word_fire && v_phase_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_fire && v_phase_q) begin
      v_word_o.slot  <= v_slot_q;
      v_word_o.index <= word_q;
      v_word_o.data  <= word_i.data;
    end
  end

  // Hold the loaded group for issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
    end else if (group_done) begin
      desc_valid_q <= 1'b1;
    end else if (start && !start_fin) begin
      desc_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_done) begin
      desc_q.ctx <= page_q.ctx;
      desc_q.tenant <= page_q.tenant;
      desc_q.rows_m1 <= page_q.rows_m1;
      desc_q.first <= page_q.first && (group_q == '0);
      desc_q.page_end <= last_group;
      desc_q.err <= page_err_q || word_i.err;
      desc_q.tree <= page_q.tree;
      desc_q.node <= page_q.node_base + NODE_W'({group_q, 2'b00});
      desc_q.tokens <= token_mask;
      desc_q.v_slot <= v_slot_q;
    end
  end

  // Start a pass on an even cycle once the spacing has elapsed, finalize first. Every row then
  // issues on a cycle of its own parity, which keeps accumulator reads and writes of the PV array
  // in different banks.
  assign start = run_q && !pass_active_q && !phase_q && (since_q == SinceFull) &&
      (fin_valid_i || desc_valid_q);
  assign start_fin = fin_valid_i;
  assign fin_ready_o = start && start_fin;

  always_comb begin
    cur = pass_q;
    cur_fin = pass_fin_q;
    cur_row = row_q;
    if (!pass_active_q) begin
      cur_fin = start_fin;
      cur_row = '0;
      if (start_fin) begin
        cur = '0;
        cur.ctx = fin_i.ctx;
        cur.rows_m1 = fin_i.rows_m1;
      end else begin
        cur = desc_q;
      end
    end
  end

  // Hold each row of a job's first group on a context being spilled until the spill has read
  // that row's statistics and accumulator row. The softmax and PV updates of the row follow its
  // issue, so none of them can overwrite what the spill still has to read.
  logic row_released;
  logic row_held;
  logic held_q;

  assign row_released = (cur.ctx != release_ctx_i) ||
                        (release_stat_i[cur_row] && release_acc_i[cur_row]);
  assign row_held = (start || pass_active_q) && !cur_fin && cur.first &&
                    !(row_released && (phase_q == cur_row[0]));

  // Issue a finalize row only with an output buffer credit and on the parity of its row
  assign credit_ok = (credit_q != '0) && (phase_q == cur_row[0]);
  assign issue = (start || pass_active_q) && (cur_fin ? credit_ok : !row_held);
  assign credit_take = issue && cur_fin;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
      since_q <= SinceFull;
      held_q <= 1'b0;
      pass_active_q <= 1'b0;
      pass_fin_q <= 1'b0;
      row_q <= '0;
      credit_q <= CreditFull;
    end else begin
      phase_q <= !phase_q;

      // Count the group spacing from the last row of a held pass, so that each row's next update
      // still comes a whole group after its last one
      if (start || (issue && held_q)) begin
        since_q <= SinceW'(1);
      end else if (since_q != SinceFull) begin
        since_q <= since_q + 1'b1;
      end
      if (start) begin
        held_q <= row_held;
      end else if (row_held) begin
        held_q <= 1'b1;
      end
      if (start) begin
        pass_fin_q <= start_fin;
      end
      if (issue) begin
        row_q <= cur_row + 1'b1;
        pass_active_q <= (cur_row != cur.rows_m1);
      end else if (start) begin
        row_q <= '0;
        pass_active_q <= 1'b1;
      end
      if (credit_take && !out_credit_i) begin
        credit_q <= credit_q - 1'b1;
      end else if (!credit_take && out_credit_i) begin
        credit_q <= credit_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      pass_q <= cur;
    end
  end

  // Register the issued row. The busy tenant is reset too, so that every output of the array is
  // known from reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_o   <= 1'b0;
      fin_job_valid_o <= 1'b0;
      busy_valid_o    <= 1'b0;
      busy_tenant_o   <= '0;
    end else begin
      issue_valid_o   <= issue;
      fin_job_valid_o <= start && start_fin;
      busy_valid_o    <= issue && !cur_fin;
      if (issue && !cur_fin) begin
        busy_tenant_o <= cur.tenant;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      issue_o.tag.ctx <= cur.ctx;
      issue_o.tag.row <= cur_row;
      issue_o.tag.fin <= cur_fin;
      issue_o.tag.first <= !cur_fin && cur.first;
      issue_o.tag.group_start <= !cur_fin && (cur_row == '0);
      issue_o.tag.page_end <= !cur_fin && cur.page_end && (cur_row == cur.rows_m1);
      issue_o.tag.pass_end <= cur_fin && (cur_row == cur.rows_m1);
      issue_o.tag.err <= !cur_fin && cur.err;
      issue_o.tag.v_slot <= cur.v_slot;
      issue_o.tree <= cur.tree;
      issue_o.node <= cur.node;
      issue_o.tokens <= cur_fin ? '0 : cur.tokens;
    end
    if (start && start_fin) begin
      fin_job_o <= fin_i;
    end
  end

  `YR_ASSERT_KNOWN(ticket_valid_known_a, ticket_valid_i)
  `YR_ASSERT_KNOWN(word_valid_known_a, word_valid_i)
  `YR_ASSERT_KNOWN(fin_valid_known_a, fin_valid_i)
  `YR_ASSERT_STABLE(ticket_stable_a, ticket_valid_i, ticket_ready_o, ticket_i)
  `YR_ASSERT_STABLE(word_stable_a, word_valid_i, word_ready_o, {word_i, word_is_v_i})
  `YR_ASSERT_STABLE(fin_stable_a, fin_valid_i, fin_ready_o, fin_i)
  `YR_ASSERT(ticket_tokens_a,
             ticket_fire |-> (ticket_i.tokens != '0) && (ticket_i.tokens <= 5'(PAGE_TOKENS)))
  `YR_ASSERT(word_order_a, word_fire |-> (word_is_v_i == v_phase_q))
  `YR_ASSERT_NEVER(credit_overflow_a, out_credit_i && !credit_take && (credit_q == CreditFull))
  `YR_ASSERT_NEVER(v_release_idle_a, v_release_valid_i && !v_busy_q[v_release_slot_i])
  `YR_ASSERT_NEVER(k_copy_idle_a, k_copy_i && !k_busy_q)
  `YR_ASSERT_NEVER(desc_overrun_a, group_done && desc_valid_q && !(start && !start_fin))
  `YR_ASSERT(issue_parity_a, issue |-> (phase_q == cur_row[0]))
  `YR_ASSERT_NEVER(ticket_loading_a, ticket_fire && loading_i[ticket_i.ctx])
  `YR_ASSERT_NEVER(row_unreleased_a, issue && !cur_fin && !row_released)
  `YR_ASSERT(busy_row_a, busy_valid_o == (issue_valid_o && !issue_o.tag.fin))

endmodule
