// Completion order on each sequence

`include "yr_assert.svh"

module yr_order_checks
  import yr_pkg::*;
#(
    parameter int unsigned NUM_DONE = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Decode verdicts
    input logic        consume_i,
    input cmd_t        cmd_i,
    input logic [15:0] raw_seq_i,
    input logic        format_bad_i,
    input logic        fail_i,
    input status_e     fail_status_i,
    input tenant_t     named_tenant_i,
    input logic        own_i,

    // Completion unit inputs
    input logic  [NUM_DONE-1:0] done_valid_i,
    input done_t [NUM_DONE-1:0] done_i,
    input logic  [NUM_DONE-1:0] done_ready_i
);

  typedef struct {
    ring_idx_t   index;
    logic [15:0] raw_seq;
    seq_t        seq;
    seq_t        child;
    logic        has_child;
    logic        ordered;
  } record_t;

  record_t in_flight[NUM_TENANTS][$];
  logic broken_q;
  logic unknown_q;

  // Tell whether two commands name a common sequence
  function automatic logic shares(record_t a, record_t b);
    shares = (a.seq == b.seq) || (a.has_child && a.child == b.seq) ||
             (b.has_child && b.child == a.seq) ||
             (a.has_child && b.has_child && a.child == b.child);
  endfunction

  // Refusals before the lock wait (a bad field, SEQ_NEW naming another tenant, FORK onto
  // another tenant's sequence) take no lock and may pass earlier commands of the sequence
  logic foreign_early;
  logic ordered;
  logic child;

  assign foreign_early = fail_i && fail_status_i == ST_FOREIGN_SEQUENCE &&
                         ((cmd_i.opcode == OP_SEQ_NEW) ? (named_tenant_i != cmd_i.tenant) : own_i);
  assign ordered = !format_bad_i && !foreign_early;
  assign child = (cmd_i.opcode == OP_FORK) &&
                 !(fail_i && fail_status_i == ST_FOREIGN_SEQUENCE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NUM_TENANTS; t++) in_flight[t].delete();
      broken_q  <= 1'b0;
      unknown_q <= 1'b0;
    end else begin
      broken_q  <= 1'b0;
      unknown_q <= 1'b0;

      // Match each accepted completion to the oldest command of its ring slot
      for (int s = 0; s < NUM_DONE; s++) begin
        if (done_valid_i[s] && done_ready_i[s]) begin
          int found;
          found = -1;
          foreach (in_flight[done_i[s].tenant][k]) begin
            if (found < 0 && in_flight[done_i[s].tenant][k].index == done_i[s].index &&
                in_flight[done_i[s].tenant][k].raw_seq == done_i[s].seq) begin
              found = k;
            end
          end
          if (found < 0) begin
            unknown_q <= 1'b1;
            $display("order check: tenant %0d slot %0d seq %0d completed with no command in flight",
                     done_i[s].tenant, done_i[s].index, done_i[s].seq);
          end else begin
            record_t done_cmd;
            done_cmd = in_flight[done_i[s].tenant][found];
            if (done_cmd.ordered) begin
              for (int k = 0; k < found; k++) begin
                if (in_flight[done_i[s].tenant][k].ordered &&
                    shares(in_flight[done_i[s].tenant][k], done_cmd)) begin
                  broken_q <= 1'b1;
                  $display("order check: tenant %0d slot %0d (seq %0d) completed ahead of slot %0d (seq %0d)",
                           done_i[s].tenant, done_cmd.index, done_cmd.seq,
                           in_flight[done_i[s].tenant][k].index, in_flight[done_i[s].tenant][k].seq);
                end
              end
            end
            in_flight[done_i[s].tenant].delete(found);
          end
        end
      end

      // Record each command as decode lets it go
      if (consume_i) begin
        in_flight[cmd_i.tenant].push_back('{
            index: cmd_i.index,
            raw_seq: raw_seq_i,
            seq: cmd_i.seq,
            child: cmd_i.seq2,
            has_child: child,
            ordered: ordered
        });
      end
    end
  end

  `YR_ASSERT_NEVER(a_ring_order_on_sequence, broken_q)
  `YR_ASSERT_NEVER(a_completion_in_flight, unknown_q)

endmodule

bind yr_engine yr_order_checks #(
    .NUM_DONE(NUM_DONE)
) u_order_checks (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .consume_i     (u_ring_fe.consume),
    .cmd_i         (u_ring_fe.cmd_q),
    .raw_seq_i     (u_ring_fe.raw_seq_q),
    .format_bad_i  (u_ring_fe.format_bad_q),
    .fail_i        (u_ring_fe.decide_fail),
    .fail_status_i (u_ring_fe.fail_status),
    .named_tenant_i(u_ring_fe.named_tenant_q),
    .own_i         (u_ring_fe.own),
    .done_valid_i  (done_valid),
    .done_i        (done),
    .done_ready_i  (done_ready)
);
