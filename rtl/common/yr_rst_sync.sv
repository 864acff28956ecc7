// Reset synchronizer

module yr_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);
  `include "yr_assert.svh"

  logic [1:0] stage_q;

  // Clear at once, release after two edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[0], 1'b1};
    end
  end

  assign rst_no = stage_q[1];

endmodule
