// Floating-point unit stimulus and checker

module fp_harness
  import fp_tb_pkg::*;
#(
    parameter fp_op_e Op = OP_ADD,
    parameter string Name = "fp",
    parameter int unsigned Latency = 1,
    parameter int unsigned NumRandom = 20000,
    // Bound on approximate results, in units in the last place
    parameter real MaxUlp = 1.0
) (
    output logic        clk_o,
    output logic        rst_no,
    output logic        valid_o,
    output logic [31:0] a_o,
    output logic [31:0] b_o,
    input  logic        valid_i,
    input  logic [31:0] result_i
);

  localparam int unsigned GapPercent = 25;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned MaxReports = 10;
  localparam int unsigned WatchdogCycles = 4 * (NumRandom + 2000);

  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] expected;
    longint unsigned cycle;
  } pending_t;

  pending_t pending_q[$];
  longint unsigned cycle = 0;
  int unsigned num_directed;
  int unsigned num_sent = 0;
  int unsigned num_checked = 0;
  int unsigned num_failed = 0;
  int unsigned num_exact = 0;
  real max_err_all = 0.0;
  real max_err_softmax = 0.0;

  initial clk_o = 1'b0;
  always #5 clk_o = ~clk_o;

  task automatic report_failure(string what);
    num_failed++;
    if (num_failed <= MaxReports) $display("FAIL %s: %s", Name, what);
  endtask

  // Drive one operation, with an idle gap before it unless told otherwise
  task automatic send(logic [31:0] a, logic [31:0] b, bit allow_gap);
    pending_t item;
    while (allow_gap && $urandom_range(
        99
    ) < GapPercent) begin
      valid_o <= 1'b0;
      a_o     <= 'x;
      b_o     <= 'x;
      @(posedge clk_o);
    end
    item.a        = a;
    item.b        = b;
    item.expected = fp_ref_eval(Op, a, b);
    item.cycle    = cycle;
    pending_q.push_back(item);
    valid_o <= 1'b1;
    a_o     <= a;
    b_o     <= b;
    num_sent++;
    @(posedge clk_o);
  endtask

  // Reset in mid-traffic, then send in the first cycle after release. The queue is cleared
  // one edge later, once the checker can no longer take a result from before the reset.
  task automatic reset_in_traffic();
    valid_o <= 1'b0;
    rst_no  <= 1'b0;
    @(posedge clk_o);
    pending_q.delete();
    repeat (ResetCycles - 1) @(posedge clk_o);
    rst_no <= 1'b1;
    $display("INFO %s: reset applied with operations in flight", Name);
  endtask

  initial begin
    int unsigned seed;
    logic [31:0] a, b;
    num_directed = directed_count(Op);
    // Without +seed the simulator's own seed drives the random stream
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("INFO %s: seed %0d, %0d directed and %0d random operations", Name, seed,
               num_directed, NumRandom);
    end else begin
      $display("INFO %s: simulator seed, %0d directed and %0d random operations", Name,
               num_directed, NumRandom);
    end

    rst_no  = 1'b0;
    valid_o = 1'b0;
    a_o     = 'x;
    b_o     = 'x;
    repeat (ResetCycles) @(posedge clk_o);
    rst_no <= 1'b1;

    // Send the first operation in the cycle after reset is released
    for (int unsigned i = 0; i < num_directed; i++) begin
      directed_operands(Op, i, a, b);
      send(a, b, i != 0);
    end

    for (int unsigned i = 0; i < NumRandom; i++) begin
      if (i == NumRandom / 2) begin
        send(a, b, 1'b0);
        reset_in_traffic();
      end
      random_operands(Op, a, b);
      send(a, b, i != NumRandom / 2);
      if ((i + 1) % (NumRandom / 4) == 0) begin
        $display("INFO %s: %0d of %0d random operations sent", Name, i + 1, NumRandom);
      end
    end
    valid_o <= 1'b0;
    a_o     <= 'x;
    b_o     <= 'x;

    repeat (Latency + 4) @(posedge clk_o);
    if (pending_q.size() != 0) report_failure($sformatf("%0d results missing", pending_q.size()));

    if (is_approximate(Op)) begin
      $display("INFO %s: max error %.3f ulp in the softmax range, %.3f ulp overall", Name,
               max_err_softmax, max_err_all);
      $display("INFO %s: %0d of %0d results correctly rounded", Name, num_exact, num_checked);
      if (max_err_all > MaxUlp) begin
        report_failure($sformatf("max error %.3f ulp exceeds %.1f ulp", max_err_all, MaxUlp));
      end
    end

    if (num_failed != 0) begin
      $fatal(1, "FAIL %s: %0d failures in %0d results", Name, num_failed, num_checked);
    end
    $display("PASS %s: %0d results checked", Name, num_checked);
    $finish;
  end

  // Check results in order, with the published latency
  always @(posedge clk_o) begin
    cycle <= cycle + 1;
    if (!rst_no) begin
      if (cycle > ResetCycles && valid_i !== 1'b0) report_failure("valid asserted in reset");
    end else if (valid_i !== 1'b0) begin
      pending_t item;
      if (valid_i !== 1'b1) begin
        report_failure("valid unknown");
      end else if (pending_q.size() == 0) begin
        report_failure("result with no operation outstanding");
      end else begin
        item = pending_q.pop_front();
        num_checked++;
        if (cycle - item.cycle != longint'(Latency) + 1) begin
          report_failure($sformatf("latency %0d, expected %0d", cycle - item.cycle - 1, Latency));
        end
        if ($isunknown(result_i)) begin
          report_failure($sformatf("unknown result for %h %h", item.a, item.b));
        end else if (is_approximate(Op)) begin
          automatic real err = fp_ref_ulp_error(Op, item.a, result_i);
          if (result_i == item.expected) num_exact++;
          if (err > max_err_all) max_err_all = err;
          if (in_softmax_range(Op, item.a) && err > max_err_softmax) max_err_softmax = err;
          if (err > MaxUlp) begin
            report_failure(
                $sformatf(
                "x %h gave %h, expected %h (%.3g ulp)", item.a, result_i, item.expected, err));
          end
        end else if (result_i != item.expected) begin
          report_failure($sformatf(
                         "%h %h gave %h, expected %h", item.a, item.b, result_i, item.expected));
        end
      end
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk_o);
    $fatal(1, "FAIL %s: watchdog expired after %0d cycles", Name, WatchdogCycles);
  end

endmodule
