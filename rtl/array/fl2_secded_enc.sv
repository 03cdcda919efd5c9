// Hsiao SECDED check-bit generator
module fl2_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = fl2_pkg::secded_check_bits(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    output logic [CHECK_W-1:0] check
);

  // Data bits that feed each check bit
  function automatic logic [CHECK_W-1:0][DATA_W-1:0] parity_masks();
    logic [CHECK_W-1:0][DATA_W-1:0] masks;
    fl2_secded_pkg::column_t column;
    masks = '0;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      column = fl2_secded_pkg::hsiao_column(CHECK_W, index);
      for (int unsigned row = 0; row < CHECK_W; row++) masks[row][index] = column[row];
    end
    return masks;
  endfunction

  localparam logic [CHECK_W-1:0][DATA_W-1:0] PARITY_MASK = parity_masks();

  always_comb begin
    for (int unsigned row = 0; row < CHECK_W; row++) begin
      check[row] = ^(data & PARITY_MASK[row]);
    end
  end

endmodule
