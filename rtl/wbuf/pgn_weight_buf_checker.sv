// Weight buffer checker

module pgn_weight_buf_checker (
    input logic clk,
    input logic rst_n,
    input logic bank_read,
    input logic store_valid
);

  // A granted read never meets a bank write
  a_read_without_write :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !(bank_read && store_valid));

endmodule

bind pgn_weight_buf pgn_weight_buf_checker u_checker (
    .clk(clk),
    .rst_n(unit_rst_n),
    .bank_read(bank_read),
    .store_valid(store_valid)
);
