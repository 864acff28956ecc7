// Floating-point pipeline latencies

package yr_fp_pkg;

  // Pipeline depths in cycles, valid_i to valid_o
  localparam int unsigned BF16_MUL_LAT = 2;
  localparam int unsigned FP32_BF16_MUL_LAT = 3;
  localparam int unsigned FP32_ADD_LAT = 3;
  localparam int unsigned FP32_MUL_LAT = 3;
  localparam int unsigned FP32_MAX_LAT = 1;
  localparam int unsigned EXP2_LAT = 8;
  localparam int unsigned RECIP_LAT = 10;
  localparam int unsigned TO_BF16_LAT = 1;

  // Canonical quiet NaN
  localparam logic [31:0] FP32_QNAN = 32'h7fc0_0000;
  localparam logic [15:0] BF16_QNAN = 16'h7fc0;
  localparam logic [31:0] FP32_NEG_INF = 32'hff80_0000;

endpackage
