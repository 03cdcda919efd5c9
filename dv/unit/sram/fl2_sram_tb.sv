// RAM wrapper and back-door test over every macro model and both flop variants
module fl2_sram_tb;

  localparam int unsigned CHECKERS = 14;

  logic clk;
  logic [CHECKERS-1:0] done;
  int unsigned errors[CHECKERS];
  int unsigned checks[CHECKERS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Single-port wrappers
  fl2_sram_check_1p #(
      .DEPTH(1024),
      .WIDTH(576),
      .PATH ("fl2_sram_tb.u_data_1024x576.u_ram")
  ) u_data_1024x576 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  fl2_sram_check_1p #(
      .DEPTH(16),
      .WIDTH(576),
      .PATH ("fl2_sram_tb.u_data_16x576.u_ram")
  ) u_data_16x576 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  fl2_sram_check_1p #(
      .DEPTH(200),
      .WIDTH(100),
      .PATH ("fl2_sram_tb.u_1p_200x100.u_ram")
  ) u_1p_200x100 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  fl2_sram_check_1p #(
      .DEPTH(300),
      .WIDTH(64),
      .PATH ("fl2_sram_tb.u_1p_300x64.u_ram")
  ) u_1p_300x64 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  fl2_sram_check_1p #(
      .DEPTH(2048),
      .WIDTH(16),
      .PATH ("fl2_sram_tb.u_1p_2048x16.u_ram")
  ) u_1p_2048x16 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  fl2_sram_check_1p #(
      .DEPTH(16),
      .WIDTH(128),
      .PATH ("fl2_sram_tb.u_1p_16x128.u_ram")
  ) u_1p_16x128 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );

  fl2_sram_check_1p #(
      .DEPTH(4),
      .WIDTH(7),
      .PATH ("fl2_sram_tb.u_1p_4x7.u_ram")
  ) u_1p_4x7 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6]),
      .checks(checks[6])
  );

  // Two-port wrappers
  fl2_sram_check_2p #(
      .DEPTH(64),
      .WIDTH(544),
      .PATH ("fl2_sram_tb.u_tag_64x544.u_ram")
  ) u_tag_64x544 (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7]),
      .checks(checks[7])
  );

  fl2_sram_check_2p #(
      .DEPTH(128),
      .WIDTH(240),
      .PATH ("fl2_sram_tb.u_tag_128x240.u_ram")
  ) u_tag_128x240 (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8]),
      .checks(checks[8])
  );

  fl2_sram_check_2p #(
      .DEPTH(64),
      .WIDTH(128),
      .PATH ("fl2_sram_tb.u_line_64x128.u_ram")
  ) u_line_64x128 (
      .clk   (clk),
      .done  (done[9]),
      .errors(errors[9]),
      .checks(checks[9])
  );

  fl2_sram_check_2p #(
      .DEPTH(400),
      .WIDTH(40),
      .PATH ("fl2_sram_tb.u_2p_400x40.u_ram")
  ) u_2p_400x40 (
      .clk   (clk),
      .done  (done[10]),
      .errors(errors[10]),
      .checks(checks[10])
  );

  fl2_sram_check_2p #(
      .DEPTH(1024),
      .WIDTH(16),
      .PATH ("fl2_sram_tb.u_2p_1024x16.u_ram")
  ) u_2p_1024x16 (
      .clk   (clk),
      .done  (done[11]),
      .errors(errors[11]),
      .checks(checks[11])
  );

  fl2_sram_check_2p #(
      .DEPTH(4),
      .WIDTH(148),
      .PATH ("fl2_sram_tb.u_tag_4x148.u_ram")
  ) u_tag_4x148 (
      .clk   (clk),
      .done  (done[12]),
      .errors(errors[12]),
      .checks(checks[12])
  );

  fl2_sram_check_2p #(
      .DEPTH(32),
      .WIDTH(128),
      .PATH ("fl2_sram_tb.u_line_32x128.u_ram")
  ) u_line_32x128 (
      .clk   (clk),
      .done  (done[13]),
      .errors(errors[13]),
      .checks(checks[13])
  );

  // Results
  initial begin : report
    int unsigned total_errors;
    int unsigned total_checks;

    wait (&done);
    total_errors = 0;
    total_checks = 0;
    for (int index = 0; index < CHECKERS; index++) begin
      total_errors += errors[index];
      total_checks += checks[index];
      if (checks[index] == 0) begin
        total_errors++;
        $error("checker %0d compared nothing", index);
      end
    end
    $display("sram: %0d wrappers, %0d comparisons, %0d errors", CHECKERS, total_checks,
             total_errors);
    if (total_errors != 0) $fatal(1, "sram: FAIL");
    $display("sram: PASS");
    $finish;
  end

  initial begin : watchdog
    #10ms;
    $fatal(1, "sram: time-out");
  end

endmodule
