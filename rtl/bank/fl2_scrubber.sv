// Background scrubber of one bank
//
// While enabled, we offer one scrub operation per interval to the bank arbiter, visiting
// every way of a set and then the next set. The interval counts from the grant of the
// previous operation, so a busy pipeline stretches the sweep instead of bunching
// operations up. A correction found by a demand read or by a scrub is queued here as a
// by-line operation and offered ahead of the next scrub read.
module fl2_scrubber
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [23:0] interval,
    input logic correct_valid,
    input line_addr_t correct_line,
    output work_req_t req,
    input logic grant
);

  // Interval timer, loaded on every grant and whenever the scrubber is off
  logic [23:0] wait_count;
  logic due;

  assign due = wait_count == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count <= '1;
    end else if (!enable || (grant && !req.by_line)) begin
      wait_count <= interval - 1'b1;
    end else if (!due) begin
      wait_count <= wait_count - 1'b1;
    end
  end

  // Position of the next scrub read
  set_idx_t set;
  way_idx_t way;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set <= '0;
      way <= '0;
    end else if (grant && !req.by_line) begin
      way <= way + 1'b1;
      if (way == way_idx_t'(NUM_WAYS - 1)) begin
        set <= set + 1'b1;
      end
    end
  end

  // One queued correction; a second one while it waits is dropped and found again by a
  // later scrub or read of the line
  logic correct_pending;
  line_addr_t correct_queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      correct_pending <= 1'b0;
      correct_queued  <= '0;
    end else if (correct_valid && (!correct_pending || (grant && req.by_line))) begin
      correct_pending <= 1'b1;
      correct_queued  <= correct_line;
    end else if (grant && req.by_line) begin
      correct_pending <= 1'b0;
    end
  end

  // Request, corrections first
  always_comb begin
    req = '0;
    req.kind = WORK_SCRUB;
    if (correct_pending) begin
      req.valid = 1'b1;
      req.by_line = 1'b1;
      req.line = correct_queued;
    end else begin
      req.valid = enable && due;
      req.by_line = 1'b0;
      req.line = make_line('0, set, BANK_ID);
      req.way = way;
    end
  end

endmodule
