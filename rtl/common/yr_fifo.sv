// Flop FIFO

// The assertions sample rst_ni synchronously in their disable clause
/* verilator lint_off SYNCASYNCNET */
module yr_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_valid_i,
    input  T                  push_i,
    output logic              push_ready_o,
    output logic              pop_valid_o,
    output T                  pop_o,
    input  logic              pop_ready_i,
    output logic [CountW-1:0] count_o
);
  `include "yr_assert.svh"

  localparam logic [PtrW-1:0] LastPtr = PtrW'(DEPTH - 1);
  localparam logic [CountW-1:0] Full = CountW'(DEPTH);

  T storage_q[DEPTH];
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;

  assign push_ready_o = (count_q != Full);
  assign pop_valid_o = (count_q != '0);
  assign pop_o = storage_q[read_ptr_q];
  assign count_o = count_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Store data
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= push_i;
    end
  end

  `YR_ASSERT_NEVER(overflow_a, push && (count_q == Full))
  `YR_ASSERT_NEVER(underflow_a, pop && (count_q == '0))
  `YR_ASSERT_KNOWN(push_valid_known_a, push_valid_i)
  `YR_ASSERT_KNOWN(pop_ready_known_a, pop_ready_i)
  `YR_ASSERT_STABLE(push_stable_a, push_valid_i, push_ready_o, push_i)
  `YR_ASSERT_STABLE(pop_stable_a, pop_valid_o, pop_ready_i, pop_o)

endmodule
