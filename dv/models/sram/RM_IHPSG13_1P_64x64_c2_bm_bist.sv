// Behavioural model of the IHP SG13G2 64 x 64 single-port SRAM macro
module RM_IHPSG13_1P_64x64_c2_bm_bist (
    input A_CLK,
    input A_MEN,
    input A_WEN,
    input A_REN,
    input [5:0] A_ADDR,
    input [63:0] A_DIN,
    input A_DLY,
    output [63:0] A_DOUT,
    input [63:0] A_BM,
    input A_BIST_CLK,
    input A_BIST_EN,
    input A_BIST_MEN,
    input A_BIST_WEN,
    input A_BIST_REN,
    input [5:0] A_BIST_ADDR,
    input [63:0] A_BIST_DIN,
    input [63:0] A_BIST_BM
);

  fl2_sram_model_1p #(
      .DEPTH (64),
      .WIDTH (64),
      .ADDR_W(6)
  ) u_model (
      .clk(A_CLK),
      .men(A_MEN),
      .wen(A_WEN),
      .ren(A_REN),
      .addr(A_ADDR),
      .din(A_DIN),
      .bm(A_BM),
      .dly(A_DLY),
      .bist_en(A_BIST_EN),
      .dout(A_DOUT)
  );

endmodule
