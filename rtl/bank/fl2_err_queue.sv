// Error reports of one bank, sent to the error log one per cycle
//
// Every source may report in the same cycle, so each source keeps its oldest unsent
// report and a count of the reports behind it. A report that arrives while its source
// is busy is counted and sent as a copy of the kept one, so the log sees every error
// even though only the first of a burst keeps its own location.
module fl2_err_queue
  import fl2_pkg::*;
#(
    parameter int unsigned SOURCES = 5,
    parameter int unsigned COUNT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [SOURCES-1:0] in_valid,
    input err_report_t [SOURCES-1:0] in_report,
    output logic out_valid,
    output err_report_t out_report
);

  typedef logic [COUNT_W-1:0] count_t;

  count_t [SOURCES-1:0] count;
  err_report_t [SOURCES-1:0] kept;

  // Lowest source with a report goes next
  logic any_pending;
  logic [SOURCES-1:0] send;

  always_comb begin
    any_pending = 1'b0;
    send = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (count[source] != '0 && !any_pending) begin
        any_pending = 1'b1;
        send[source] = 1'b1;
      end
    end
  end

  // Counts saturate, which only a stuck error repeating every cycle can reach
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      out_valid <= 1'b0;
    end else begin
      out_valid <= any_pending;
      for (int unsigned source = 0; source < SOURCES; source++) begin
        if (in_valid[source] && !send[source] && count[source] != '1) begin
          count[source] <= count[source] + 1'b1;
        end else if (!in_valid[source] && send[source]) begin
          count[source] <= count[source] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (in_valid[source] && (count[source] == '0 || (send[source] && count[source] == 1))) begin
        kept[source] <= in_report[source];
      end
    end
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (send[source]) out_report <= kept[source];
    end
  end

endmodule
