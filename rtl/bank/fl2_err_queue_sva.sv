// Assertions on the error report queue, bound into fl2_err_queue
module fl2_err_queue_sva #(
    parameter int unsigned SOURCES = 5,
    parameter int unsigned COUNT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [SOURCES-1:0] in_valid,
    input logic [SOURCES-1:0][COUNT_W-1:0] count,
    input logic out_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // One report leaves in every cycle after one was waiting, and none otherwise
  assert property (count != '0 |=> out_valid)
  else $error("waiting report not sent");

  assert property (count == '0 |=> !out_valid)
  else $error("report sent with nothing waiting");

  // Counts move by one report at most per source and cycle
  for (genvar source = 0; source < SOURCES; source++) begin : gen_source
    assert property (in_valid[source] && count[source] != '1 |=> count[source] >= $past(count[source]))
    else $error("source %0d lost a report", source);
  end

endmodule

bind fl2_err_queue fl2_err_queue_sva #(
    .SOURCES(SOURCES),
    .COUNT_W(COUNT_W)
) u_err_queue_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .count(count),
    .out_valid(out_valid)
);
