// Assertions on the P2 update, bound into fl2_bank_update
module fl2_bank_update_sva (
    input logic clk,
    input logic rst_n,
    input logic data_read,
    input logic p2_data_we
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (!(data_read && p2_data_we))
  else $error("data RAM read and written in one cycle");

endmodule

bind fl2_bank_update fl2_bank_update_sva u_bank_update_sva (
    .clk(clk),
    .rst_n(rst_n),
    .data_read(data_read),
    .p2_data_we(p2_data_we)
);
