// Shared error log of every bank
//
// Each bank sends at most one report per cycle, and every report is counted, so the
// counters add up to NUM_BANKS reports in one cycle. The first report after the log is
// armed is kept in full. When several banks report in the cycle that fills the log, the
// lowest-numbered bank is kept and overflow is set for the others.
module fl2_err_log
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_BANKS-1:0] report_valid,
    input err_report_t [NUM_BANKS-1:0] report,
    input logic clear_valid,
    input logic clear_overflow,
    input logic clear_corrected,
    input logic clear_uncorrectable,
    output logic first_valid,
    output logic overflow,
    output err_report_t first,
    output bank_idx_t first_bank,
    output logic [31:0] corrected_count,
    output logic [31:0] uncorrectable_count,
    output logic corrected_event,
    output logic uncorrectable_event,
    output logic fatal_event
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned REPORTS_W = $clog2(NUM_BANKS + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [REPORTS_W-1:0] reports_t;

  function automatic count_t saturating_add(count_t count, reports_t reports);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(reports);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // Sort this cycle's reports
  reports_t corrected_reports;
  reports_t uncorrectable_reports;
  logic any_fatal;
  logic any_uncorrectable_irq;
  logic any_report;
  logic several_reports;
  bank_idx_t lowest_bank;

  always_comb begin
    corrected_reports = '0;
    uncorrectable_reports = '0;
    any_fatal = 1'b0;
    any_uncorrectable_irq = 1'b0;
    lowest_bank = '0;
    for (int bank = NUM_BANKS - 1; bank >= 0; bank--) begin
      if (report_valid[bank]) begin
        lowest_bank = bank_idx_t'(bank);
        if (report[bank].err_class == ERR_CORRECTED) begin
          corrected_reports = corrected_reports + 1'b1;
        end else begin
          uncorrectable_reports = uncorrectable_reports + 1'b1;
        end
        if (report[bank].err_class == ERR_TAG_DOUBLE) any_fatal = 1'b1;
        if (report[bank].err_class inside {ERR_DOUBLE_DIRTY, ERR_MEM_READ, ERR_MEM_WRITE}) begin
          any_uncorrectable_irq = 1'b1;
        end
      end
    end
  end

  assign any_report = |report_valid;
  assign several_reports = (report_valid & (report_valid - 1'b1)) != '0;

  // First error and overflow
  logic armed;

  assign armed = !first_valid || clear_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid <= 1'b0;
      overflow <= 1'b0;
      first <= '0;
      first_bank <= '0;
    end else begin
      if (armed && any_report) begin
        first_valid <= 1'b1;
        first <= report[lowest_bank];
        first_bank <= lowest_bank;
      end else if (clear_valid) begin
        first_valid <= 1'b0;
      end

      if ((armed && several_reports) || (!armed && any_report)) begin
        overflow <= 1'b1;
      end else if (clear_overflow) begin
        overflow <= 1'b0;
      end
    end
  end

  // Counters, where a clearing write still counts the reports of its own cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_count <= '0;
      uncorrectable_count <= '0;
    end else begin
      corrected_count <= saturating_add(clear_corrected ? '0 : corrected_count,
                                        corrected_reports);
      uncorrectable_count <= saturating_add(clear_uncorrectable ? '0 : uncorrectable_count,
                                            uncorrectable_reports);
    end
  end

  assign corrected_event = corrected_reports != '0;
  assign uncorrectable_event = any_uncorrectable_irq;
  assign fatal_event = any_fatal;

endmodule
