// Hsiao SECDED checker and corrector
//
// The syndrome is the stored check bits against those recomputed from the data. A
// syndrome equal to one column of H marks a single-bit error in that bit, which is
// flipped back when it is a data bit. Any other nonzero syndrome is uncorrectable.
module fl2_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = fl2_pkg::secded_check_bits(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    input  logic [CHECK_W-1:0] check,
    output logic [ DATA_W-1:0] corrected,
    output logic               single_error,
    output logic               double_error
);

  function automatic logic [DATA_W-1:0][CHECK_W-1:0] data_columns();
    logic [DATA_W-1:0][CHECK_W-1:0] columns;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      columns[index] = CHECK_W'(fl2_secded_pkg::hsiao_column(CHECK_W, index));
    end
    return columns;
  endfunction

  localparam logic [DATA_W-1:0][CHECK_W-1:0] DATA_COLUMN = data_columns();

  logic [CHECK_W-1:0] expected_check;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] data_flip;
  logic               check_flip;

  fl2_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data),
      .check(expected_check)
  );

  assign syndrome = expected_check ^ check;

  always_comb begin
    for (int unsigned index = 0; index < DATA_W; index++) begin
      data_flip[index] = syndrome == DATA_COLUMN[index];
    end
  end

  assign check_flip = syndrome != '0 && (syndrome & (syndrome - 1'b1)) == '0;
  assign corrected = data ^ data_flip;
  assign single_error = check_flip || |data_flip;
  assign double_error = syndrome != '0 && !single_error;

endmodule
