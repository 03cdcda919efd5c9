// Behavioural single-port SRAM macro with bit mask, stored in the back-door package
module fl2_sram_model_1p #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = 6
) (
    input  logic              clk,
    input  logic              men,
    input  logic              wen,
    input  logic              ren,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] din,
    input  logic [ WIDTH-1:0] bm,
    input  logic              dly,
    input  logic              bist_en,
    output logic [ WIDTH-1:0] dout
);
  import fl2_sram_backdoor_pkg::*;

  int unsigned id;

  // Random power-up contents
  initial begin : register
    id   = bd_macro_register($sformatf("%m"), DEPTH, WIDTH);
    dout = WIDTH'(random_word());
  end

  always @(posedge clk) begin
    if (men && wen) begin
      bd_macro_port_write(id, addr, bd_word_t'(din), bd_word_t'(bm));
      if (ren) dout <= WIDTH'(bd_macro_read(id, addr));
    end else if (men && ren) begin
      dout <= WIDTH'(bd_macro_read(id, addr));
      bd_macro_read_port(id, addr);
    end
  end

  // Pin ties the macro needs
  always @(posedge clk) begin
    if (dly !== 1'b1) $error("%m: DLY must be tied to 1");
    if (bist_en !== 1'b0) $error("%m: BIST mode is not modelled");
  end

endmodule
