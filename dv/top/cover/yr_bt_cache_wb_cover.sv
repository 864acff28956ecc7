// A full write-back buffer

module yr_bt_cache_wb_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic full_i,
    input logic all_failed_i
);

  c_write_back_full: cover property (@(posedge clk_i) disable iff (!rst_ni) full_i);
  c_write_back_all_failed: cover property (@(posedge clk_i) disable iff (!rst_ni) all_failed_i);

endmodule

bind yr_bt_cache_wb yr_bt_cache_wb_cover u_wb_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .full_i      (!free_any_o),
    .all_failed_i(all_failed_o)
);
