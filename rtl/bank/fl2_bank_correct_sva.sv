// Assertions on the correction write-back, bound into fl2_bank_correct
module fl2_bank_correct_sva
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pipe_en,
    input logic fix_write,
    input logic fix_valid,
    input logic capture,
    input logic [ROW_W-1:0] fix_row,
    input logic data_en,
    input logic data_we,
    input logic [ROW_W-1:0] data_row
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (fix_write |-> !pipe_en)
  else $error("correction write met a pipeline data access");

  assert property (fix_write |-> fix_valid)
  else $error("correction write without a corrected copy");

  assert property (capture |-> !fix_valid)
  else $error("corrected copy replaced before it was written");

  // A write to the row of a waiting copy must drop it
  assert property (fix_valid && !fix_write && data_en && data_we && data_row == fix_row
                   |=> !fix_valid || $past(capture))
  else $error("corrected copy kept after a newer write to its row");

endmodule

bind fl2_bank_correct fl2_bank_correct_sva u_correct_sva (
    .clk(clk),
    .rst_n(rst_n),
    .pipe_en(pipe_en),
    .fix_write(fix_write),
    .fix_valid(fix_valid),
    .capture(capture),
    .fix_row(fix_row),
    .data_en(data_en),
    .data_we(data_we),
    .data_row(data_row)
);
