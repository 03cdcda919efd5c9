// Background scrubber of one bank
//
// While enabled, we offer one scrub operation per interval to the bank arbiter, visiting
// every way of a set and then the next set. The interval counts from the grant of the
// previous operation, so a busy pipeline stretches the sweep instead of bunching
// operations up. A correction found by a demand read or by a scrub is queued here as a
// by-line operation and offered ahead of the next scrub read, and so is the refetch of a
// clean line whose data failed, which takes an MSHR from the internal pool. A refetch
// that finds its line held waits for an MSHR to end before it is offered again.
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
    input logic refetch_valid,
    input line_addr_t refetch_line,
    input way_idx_t refetch_way,
    input logic room,
    input logic revisit,
    input logic revisit_tag_error,
    input logic line_release,
    output logic refetch_busy,
    output logic refetch_p2,
    output line_addr_t refetch_queued,
    output way_idx_t refetch_queued_way,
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
  logic correct_grant;

  assign correct_grant = grant && req.by_line && req.kind == WORK_SCRUB;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      correct_pending <= 1'b0;
      correct_queued  <= '0;
    end else if (correct_valid && (!correct_pending || correct_grant)) begin
      correct_pending <= 1'b1;
      correct_queued  <= correct_line;
    end else if (correct_grant) begin
      correct_pending <= 1'b0;
    end
  end

  // One queued refetch. P2 of the granted operation says whether it must be offered
  // again (line held, no MSHR or a tag error); otherwise the MSHR took it or the line no
  // longer needs it.
  //
  // A refetch turned back by a held line or a full MSHR pool waits in REFETCH_HELD until
  // an MSHR retires or releases its line. Offering it again at once starves the line's
  // own transaction, because work goes ahead of ports and the MSHR pass pick is made a
  // cycle ahead, so it always sees the set blocked by the refetch.
  typedef enum logic [1:0] {
    REFETCH_IDLE  = 2'd0,
    REFETCH_OFFER = 2'd1,
    REFETCH_SENT  = 2'd2,
    REFETCH_HELD  = 2'd3
  } refetch_state_e;

  refetch_state_e refetch_state;
  logic [1:0] refetch_flight;
  logic refetch_grant;
  logic released_in_flight;

  assign refetch_grant = grant && req.kind == WORK_REFETCH;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refetch_state <= REFETCH_IDLE;
      refetch_flight <= '0;
      released_in_flight <= 1'b0;
    end else begin
      refetch_flight <= {refetch_flight[0], refetch_grant};
      released_in_flight <= refetch_state == REFETCH_SENT && !refetch_flight[1]
          && (released_in_flight || line_release);
      unique case (refetch_state)
        REFETCH_IDLE: begin
          if (refetch_valid) begin
            refetch_state <= REFETCH_OFFER;
          end
        end
        REFETCH_OFFER: begin
          if (refetch_grant) begin
            refetch_state <= REFETCH_SENT;
          end
        end
        REFETCH_SENT: begin
          if (refetch_flight[1] && !revisit) begin
            refetch_state <= REFETCH_IDLE;
          end else if (refetch_flight[1]) begin
            refetch_state <= revisit_tag_error || released_in_flight || line_release
                ? REFETCH_OFFER : REFETCH_HELD;
          end
        end
        REFETCH_HELD: begin
          if (line_release) begin
            refetch_state <= REFETCH_OFFER;
          end
        end
        default: begin
          refetch_state <= REFETCH_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (refetch_state == REFETCH_IDLE && refetch_valid) begin
      refetch_queued <= refetch_line;
      refetch_queued_way <= refetch_way;
    end
  end

  assign refetch_busy = refetch_state != REFETCH_IDLE;
  assign refetch_p2   = refetch_flight[1];

  // Request: corrections, then the refetch, then scrub reads
  always_comb begin
    req = '0;
    req.kind = WORK_SCRUB;
    if (correct_pending) begin
      req.valid = 1'b1;
      req.by_line = 1'b1;
      req.line = correct_queued;
    end else if (refetch_state == REFETCH_OFFER && room) begin
      req.valid = 1'b1;
      req.kind = WORK_REFETCH;
      req.by_line = 1'b1;
      req.line = refetch_queued;
      req.way = refetch_queued_way;
    end else begin
      req.valid = enable && due;
      req.by_line = 1'b0;
      req.line = make_line('0, set, BANK_ID);
      req.way = way;
    end
  end

endmodule
