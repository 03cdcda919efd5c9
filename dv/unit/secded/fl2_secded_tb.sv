// SECDED codec test for the data word and every build's tag entry width
module fl2_secded_tb;

  localparam int unsigned WIDTHS = 4;

  logic [WIDTHS-1:0] done;
  int unsigned errors[WIDTHS];
  longint unsigned checks[WIDTHS];

  fl2_secded_check #(
      .DATA_W(64),
      .WORDS (120)
  ) u_data_word (
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  fl2_secded_check #(
      .DATA_W(27),
      .WORDS (300)
  ) u_tag_large (
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  fl2_secded_check #(
      .DATA_W(24),
      .WORDS (300)
  ) u_tag_small (
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  fl2_secded_check #(
      .DATA_W(30),
      .WORDS (300)
  ) u_tag_formal (
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  initial begin : report
    int unsigned total_errors;
    longint unsigned total_checks;

    wait (&done);
    total_errors = 0;
    total_checks = 0;
    for (int index = 0; index < WIDTHS; index++) begin
      total_errors += errors[index];
      total_checks += checks[index];
      if (checks[index] == 0) begin
        total_errors++;
        $error("width checker %0d compared nothing", index);
      end
    end
    $display("secded: %0d checks, %0d errors", total_checks, total_errors);
    if (total_errors != 0) $fatal(1, "secded: FAIL");
    $display("secded: PASS");
    $finish;
  end

endmodule
