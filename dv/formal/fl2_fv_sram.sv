// Synthesizable stand-in for the 64 x 64 single-port macro, used by the proofs only
module RM_IHPSG13_1P_64x64_c2_bm_bist (
    input logic A_CLK,
    input logic A_MEN,
    input logic A_WEN,
    input logic A_REN,
    input logic [5:0] A_ADDR,
    input logic [63:0] A_DIN,
    input logic A_DLY,
    output logic [63:0] A_DOUT,
    input logic [63:0] A_BM,
    input logic A_BIST_CLK,
    input logic A_BIST_EN,
    input logic A_BIST_MEN,
    input logic A_BIST_WEN,
    input logic A_BIST_REN,
    input logic [5:0] A_BIST_ADDR,
    input logic [63:0] A_BIST_DIN,
    input logic [63:0] A_BIST_BM
);

  // The formal build uses one row per set and way, so the upper rows are left out
  localparam int unsigned ROWS = fl2_pkg::SETS_PER_BANK * fl2_pkg::NUM_WAYS;

  logic [63:0] mem[ROWS];
  logic [$clog2(ROWS)-1:0] row;
  logic unused;

  assign row = A_ADDR[$clog2(ROWS)-1:0];
  assign unused = ^{A_ADDR, A_DLY, A_BIST_CLK, A_BIST_EN, A_BIST_MEN, A_BIST_WEN, A_BIST_REN,
                    A_BIST_ADDR, A_BIST_DIN, A_BIST_BM};

  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN) mem[row] <= (mem[row] & ~A_BM) | (A_DIN & A_BM);
    if (A_MEN && A_REN && !A_WEN) A_DOUT <= mem[row];
  end

endmodule
