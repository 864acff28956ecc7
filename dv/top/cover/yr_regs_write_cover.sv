// A refused weight of 0

module yr_regs_write_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic weight_zero_i
);

  c_weight_zero_refused: cover property (@(posedge clk_i) disable iff (!rst_ni) weight_zero_i);

endmodule

bind yr_regs_write yr_regs_write_cover u_regs_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .weight_zero_i(wr_state_q == WR_COMMIT && wr_sel_q.id == REG_WEIGHT && w_data_q == '0 &&
                   !wr_legal_q)
);
