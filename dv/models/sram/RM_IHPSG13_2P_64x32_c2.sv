// Behavioural model of the IHP SG13G2 64 x 32 two-port SRAM macro without bit masks
module RM_IHPSG13_2P_64x32_c2 (
    input A_CLK,
    input A_MEN,
    input A_WEN,
    input A_REN,
    input [5:0] A_ADDR,
    input [31:0] A_DIN,
    input A_DLY,
    output [31:0] A_DOUT,
    input B_CLK,
    input B_MEN,
    input B_WEN,
    input B_REN,
    input [5:0] B_ADDR,
    input [31:0] B_DIN,
    input B_DLY,
    output [31:0] B_DOUT
);

  fl2_sram_model_2p #(
      .DEPTH (64),
      .WIDTH (32),
      .ADDR_W(6)
  ) u_model (
      .a_clk(A_CLK),
      .a_men(A_MEN),
      .a_wen(A_WEN),
      .a_ren(A_REN),
      .a_addr(A_ADDR),
      .a_din(A_DIN),
      .a_bm({32{1'b1}}),
      .a_dly(A_DLY),
      .a_bist_en(1'b0),
      .a_dout(A_DOUT),
      .b_clk(B_CLK),
      .b_men(B_MEN),
      .b_wen(B_WEN),
      .b_ren(B_REN),
      .b_addr(B_ADDR),
      .b_din(B_DIN),
      .b_bm({32{1'b1}}),
      .b_dly(B_DLY),
      .b_bist_en(1'b0),
      .b_dout(B_DOUT)
  );

endmodule
