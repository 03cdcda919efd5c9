// Way walker of one bank: retirement and maintenance operations through the pipeline
//
// A walk visits one entry, every set of one way, every set and way, or the lines of an
// address range that fall in this bank, and sends one work operation per visit at most
// every WALK_RATE cycles (8 at least). P2 tells us whether a visit found its way held
// by a transaction, and such visits go to a small revisit queue. The MSHR holding the
// entry at the head of the queue keeps it for us when it ends, and the queue is served
// once the sequence is done, the queue is full or such an entry is waiting. The walk
// ends when the sequence and the queue are empty and every MSHR it took has retired.
module fl2_way_walker
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Command from the register block
    input logic start,
    input walk_cmd_t cmd,
    input logic [7:0] rate,

    // Work request to the arbiter
    input logic room,
    output work_req_t req,
    input logic grant,

    // Outcome of the visit in P2, and MSHRs still working for the walk
    input logic result,
    input logic revisit,
    input logic work_pending,

    // Claim on the entry at the head of the revisit queue
    output walk_claim_t claim,
    input logic claim_ready,

    output line_addr_t range_first,
    output line_addr_t range_last,
    output logic busy
);

  localparam int unsigned REVISIT_DEPTH = 4;
  localparam int unsigned REVISIT_W = $clog2(REVISIT_DEPTH);
  localparam logic [7:0] MIN_RATE = 8'd8;
  localparam int unsigned WIDE_LINE_W = LINE_ADDR_W + 1;
  localparam line_addr_t BANK_MASK = line_addr_t'(NUM_BANKS - 1);

  typedef logic [WIDE_LINE_W-1:0] wide_line_t;

  typedef struct packed {
    line_addr_t line;
    way_idx_t   way;
  } visit_t;

  work_kind_e kind;
  walk_scope_e scope;
  line_addr_t first_line;
  line_addr_t last_line;
  set_idx_t next_set;
  way_idx_t next_way;
  line_addr_t next_line;
  logic sequence_done;
  logic in_flight;
  logic [7:0] timer;
  visit_t issued;

  // Revisit queue
  visit_t queue[REVISIT_DEPTH];
  logic [REVISIT_W-1:0] queue_head;
  logic [REVISIT_W-1:0] queue_tail;
  logic [REVISIT_W:0] queue_count;
  logic queue_empty;
  logic queue_full;
  logic queue_push;
  logic queue_pop;

  assign queue_empty = queue_count == '0;
  assign queue_full  = queue_count == (REVISIT_W + 1)'(REVISIT_DEPTH);
  assign queue_push  = result && revisit;

  // First line of the range in this bank
  line_addr_t bank_line;
  wide_line_t bank_first;
  logic range_empty;

  assign bank_line = (cmd.first_line & ~BANK_MASK) | line_addr_t'(BANK_ID);
  assign bank_first = (bank_line < cmd.first_line)
      ? wide_line_t'(bank_line) + wide_line_t'(NUM_BANKS) : wide_line_t'(bank_line);
  assign range_empty = bank_first > wide_line_t'(cmd.last_line);

  // Next visit of the sequence and whether it is the last one
  visit_t sequence_visit;
  wide_line_t following_line;
  logic sequence_last;

  assign following_line = wide_line_t'(next_line) + wide_line_t'(NUM_BANKS);

  always_comb begin
    sequence_visit.line = make_line('0, next_set, BANK_ID);
    sequence_visit.way = next_way;
    sequence_last = 1'b1;
    unique case (scope)
      WALK_ENTRY: sequence_last = 1'b1;
      WALK_WAY:   sequence_last = next_set == set_idx_t'(SETS_PER_BANK - 1);
      WALK_ALL: begin
        sequence_last = next_set == set_idx_t'(SETS_PER_BANK - 1)
            && next_way == way_idx_t'(NUM_WAYS - 1);
      end
      default: begin
        sequence_visit.line = next_line;
        sequence_last = following_line > wide_line_t'(last_line);
      end
    endcase
  end

  // Request: the sequence first, the queue once the sequence is done or the queue is full
  logic   from_queue;
  logic   has_visit;
  visit_t visit;

  assign from_queue = !queue_empty && (sequence_done || queue_full || claim_ready);
  assign has_visit = !sequence_done || !queue_empty;
  assign visit = from_queue ? queue[queue_head] : sequence_visit;
  assign queue_pop = grant && from_queue;

  always_comb begin
    req = '0;
    req.valid = busy && !in_flight && timer == '0 && has_visit && room;
    req.kind = kind;
    req.by_line = scope == WALK_RANGE;
    req.line = visit.line;
    req.way = visit.way;
    req.may_alloc_wb = kind != WORK_INVALIDATE;
  end

  // Sequence, pacing and completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      sequence_done <= 1'b1;
      in_flight <= 1'b0;
      timer <= '0;
      queue_head <= '0;
      queue_tail <= '0;
      queue_count <= '0;
    end else begin
      if (start) begin
        busy <= 1'b1;
        sequence_done <= cmd.scope == WALK_RANGE && range_empty;
        in_flight <= 1'b0;
        timer <= '0;
        queue_head <= '0;
        queue_tail <= '0;
        queue_count <= '0;
      end else begin
        if (busy && sequence_done && queue_empty && !in_flight && !work_pending) begin
          busy <= 1'b0;
        end

        if (grant) begin
          in_flight <= 1'b1;
          timer <= ((rate < MIN_RATE) ? MIN_RATE : rate) - 8'd1;
          if (!from_queue && sequence_last) begin
            sequence_done <= 1'b1;
          end
        end else if (timer != '0) begin
          timer <= timer - 8'd1;
        end
        if (result) begin
          in_flight <= 1'b0;
        end

        if (queue_push) begin
          queue_tail <= queue_tail + REVISIT_W'(1);
        end
        if (queue_pop) begin
          queue_head <= queue_head + REVISIT_W'(1);
        end
        queue_count <= queue_count + (REVISIT_W + 1)'(queue_push) - (REVISIT_W + 1)'(queue_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      kind <= cmd.kind;
      scope <= cmd.scope;
      first_line <= cmd.first_line;
      last_line <= cmd.last_line;
      next_set <= (cmd.scope == WALK_ENTRY) ? cmd.set : '0;
      next_way <= (cmd.scope == WALK_ALL) ? '0 : cmd.way;
      next_line <= line_addr_t'(bank_first);
    end else if (grant && !from_queue) begin
      unique case (scope)
        WALK_WAY:   next_set <= next_set + set_idx_t'(1);
        WALK_ALL: begin
          next_way <= next_way + way_idx_t'(1);
          if (next_way == way_idx_t'(NUM_WAYS - 1)) begin
            next_set <= next_set + set_idx_t'(1);
          end
        end
        WALK_RANGE: next_line <= line_addr_t'(following_line);
        default: begin
        end
      endcase
    end
    if (grant) begin
      issued <= visit;
    end
    if (queue_push) begin
      queue[queue_tail] <= issued;
    end
  end

  assign claim.valid = busy && !queue_empty;
  assign claim.by_line = scope == WALK_RANGE;
  assign claim.line = queue[queue_head].line;
  assign claim.way = queue[queue_head].way;

  assign range_first = first_line;
  assign range_last  = last_line;

endmodule
