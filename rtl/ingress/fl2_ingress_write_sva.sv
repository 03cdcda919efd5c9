// Assertions on the write records, trails and holds of one port, bound into fl2_ingress_write
module fl2_ingress_write_sva
  import fl2_pkg::*;
#(
    parameter int unsigned TRAIL_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_fire,
    input logic wack_pop,
    input logic bvalid,
    input logic b_fire,
    input logic b_start,
    input logic b_trail,
    input logic b_last,
    input logic [RECORD_W-1:0] b_buf,
    input logic [WRITE_RECORDS-1:0][3:0] state_q,
    input logic [WRITE_RECORDS-1:0][WRITE_RECORDS-1:0] older_q,
    input logic [WRITE_RECORDS-1:0][ACE_ID_W-1:0] id_q,
    input logic [WRITE_RECORDS-1:0] reserved_q,
    input logic [WRITE_RECORDS-1:0] error_q,
    input logic [WRITE_RECORDS-1:0][TRAIL_W-1:0] trail_q,
    input logic fold_fire,
    input logic [RECORD_W-1:0] fold_from,
    input logic [RECORD_W-1:0] fold_into,
    input logic [WRITE_RECORDS-1:0][RECORD_W-1:0] wack_fifo_q,
    input logic [WRITE_RECORDS-1:0] wack_last_q,
    input logic [RECORD_W-1:0] wack_head_q,
    input logic [RECORD_W:0] wack_count_q,
    input logic hold_all_q,
    input logic snoop_issued
);

  // States of fl2_ingress_write
  localparam logic [3:0] STATE_FREE = 4'd0;
  localparam logic [3:0] STATE_RESP = 4'd7;
  localparam logic [3:0] STATE_WACK = 4'd9;
  localparam logic [3:0] STATE_TRAIL = 4'd10;
  localparam logic [3:0] STATE_TRAIL_WACK = 4'd11;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reset at the previous edge. Properties that read the previous cycle skip the first
  // cycle after a reset, because that sample predates the reset and rst_n is high again.
  logic was_reset;

  always_ff @(posedge clk) was_reset <= !rst_n;

  function automatic bit before_b(logic [3:0] state);
    return !(state inside {STATE_FREE, STATE_WACK, STATE_TRAIL, STATE_TRAIL_WACK});
  endfunction

  function automatic bit in_order(logic [3:0] state);
    return !(state inside {STATE_FREE, STATE_WACK, STATE_TRAIL_WACK});
  endfunction

  // Writes taken on AW and not yet acknowledged
  int unsigned open_writes_q;

  always_ff @(posedge clk) begin
    if (!rst_n) open_writes_q <= 0;
    else open_writes_q <= open_writes_q + 32'(alloc_fire) - 32'(wack_pop);
  end

  // Every open write is a record before its own B, a write counted on a record, or a B
  // waiting for its WACK
  int unsigned waiting_for_b;
  int unsigned counted;
  int unsigned largest_count;

  always_comb begin
    waiting_for_b = 0;
    counted = 0;
    largest_count = 0;
    for (int b = 0; b < WRITE_RECORDS; b++) begin
      waiting_for_b += 32'(before_b(state_q[b]));
      counted += 32'(trail_q[b]);
      if (32'(trail_q[b]) > largest_count) largest_count = 32'(trail_q[b]);
    end
  end

  writes_conserved :
  assert property (open_writes_q == waiting_for_b + counted + 32'(wack_count_q))
  else
    $error(
        "write records: %0d open writes, %0d records before B, %0d counted, %0d B owe WACK",
        open_writes_q,
        waiting_for_b,
        counted,
        wack_count_q
    );

  count_not_saturated :
  assert property (largest_count < (1 << TRAIL_W) - 1)
  else $error("write records: a count of %0d saturates", largest_count);

  fold_fits :
  assert property (fold_fire |->
      32'(trail_q[fold_into]) + 32'(trail_q[fold_from]) + 1 < (1 << TRAIL_W) - 1)
  else $error("write records: a fold onto record %0d saturates its count", fold_into);

  // A record has its count only before its own B and during its trail, and every record
  // waiting for its last WACK has exactly one entry flagged last
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < WRITE_RECORDS; b++) begin
        int unsigned last_entries;
        last_entries = 0;
        for (int e = 0; e < WRITE_RECORDS; e++) begin
          if (32'(e) < 32'(wack_count_q)) begin
            logic [RECORD_W-1:0] slot;
            slot = wack_head_q + RECORD_W'(e);
            if (wack_fifo_q[slot] == RECORD_W'(b) && wack_last_q[slot]) last_entries++;
          end
        end
        assert (last_entries == 32'(state_q[b] inside {STATE_WACK, STATE_TRAIL_WACK}))
        else $error("write records: record %0d has %0d last WACK entries", b, last_entries);
        assert (state_q[b] != STATE_TRAIL || trail_q[b] != '0)
        else $error("write records: record %0d sends a trail with no count", b);
        assert (!(state_q[b] inside {STATE_FREE, STATE_WACK, STATE_TRAIL_WACK}) || trail_q[b] == '0)
        else $error("write records: record %0d keeps a count after its trail", b);
      end
    end
  end

  // The open records of one ID form one order, which the folds keep
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int a = 0; a < WRITE_RECORDS; a++) begin
        assert (!older_q[a][a])
        else $error("write records: record %0d is older than itself", a);
        for (int b = 0; b < WRITE_RECORDS; b++) begin
          if (a != b && in_order(state_q[a]) && in_order(state_q[b]) && id_q[a] == id_q[b]) begin
            assert (older_q[a][b] != older_q[b][a])
            else $error("write records: records %0d and %0d of one ID are not ordered", a, b);
          end
          if (older_q[a][b]) begin
            assert (in_order(state_q[b]) && id_q[a] == id_q[b])
            else $error("write records: record %0d waits for record %0d, which is done", a, b);
          end
        end
      end
    end
  end

  // Folds take a performed WriteBack, WriteClean or Evict onto the record just ahead of it
  fold_legal :
  assert property (fold_fire |-> state_q[fold_from] == STATE_RESP && reserved_q[fold_from]
      && !error_q[fold_from] && older_q[fold_from][fold_into]
      && (older_q[fold_from] & ~(WRITE_RECORDS'(1) << fold_into)) == older_q[fold_into])
  else $error("write records: fold of record %0d onto record %0d", fold_from, fold_into);

  fold_not_onto_b :
  assert property (fold_fire |-> !(bvalid && b_buf == fold_into))
  else $error("write records: fold onto record %0d while its B is on the channel", fold_into);

  fold_leaves_order :
  assert property (fold_fire |=> state_q[$past(fold_from)] == STATE_FREE)
  else $error("write records: folded record %0d was not freed", $past(fold_from));

  // No write of an ID gets its B while an older write of the ID waits, trail included
  b_in_order :
  assert property (b_start && !b_trail |-> older_q[b_buf] == '0)
  else $error("write records: B of record %0d ahead of an older write of its ID", b_buf);

  trail_after_own_b :
  assert property (bvalid && b_trail |-> older_q[b_buf] == '0 && trail_q[b_buf] != '0)
  else $error("write records: trail B of record %0d out of order", b_buf);

  // Trail B only with hold_all already registered high and no AC on the channel
  trail_b_held :
  assert property (bvalid && b_trail |-> hold_all_q && !snoop_issued)
  else $error("write records: trail B without every snoop held");

  // With hold_all high the snoop port withdraws every announced snoop at its check, so no
  // AC rises until hold_all falls
  no_ac_under_hold_all :
  assert property (hold_all_q && !snoop_issued |=> !snoop_issued)
  else $error("write records: AC issued while every snoop was held");

  logic trailing;

  always_comb begin
    trailing = 1'b0;
    for (int b = 0; b < WRITE_RECORDS; b++) begin
      if (state_q[b] inside {STATE_TRAIL, STATE_TRAIL_WACK}) trailing = 1'b1;
    end
  end

  held_through_trail :
  assert property (trailing |-> hold_all_q)
  else $error("write records: a trail B or its WACK is owed without hold_all");

  hold_all_rises_after_own_b :
  assert property (disable iff (!rst_n || was_reset)
      $rose(hold_all_q) |-> $past(b_fire && !b_trail && !b_last))
  else $error("write records: hold_all rose without the own B of a record with a count");

  hold_all_falls_after_wack :
  assert property (disable iff (!rst_n || was_reset) $fell(hold_all_q) |-> $past(wack_pop))
  else $error("write records: hold_all fell without a WACK");

endmodule

bind fl2_ingress_write fl2_ingress_write_sva #(
    .TRAIL_W(TRAIL_W)
) u_ingress_write_sva (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_fire(alloc_fire),
    .wack_pop(wack_pop),
    .bvalid(bvalid),
    .b_fire(b_fire),
    .b_start(b_start),
    .b_trail(b_trail),
    .b_last(b_last),
    .b_buf(b_buf),
    .state_q(state_q),
    .older_q(older_q),
    .id_q(id_q),
    .reserved_q(reserved_q),
    .error_q(error_q),
    .trail_q(trail_q),
    .fold_fire(fold_fire),
    .fold_from(fold_from),
    .fold_into(fold_into),
    .wack_fifo_q(wack_fifo_q),
    .wack_last_q(wack_last_q),
    .wack_head_q(wack_head_q),
    .wack_count_q(wack_count_q),
    .hold_all_q(hold_all_q),
    .snoop_issued(snoop_issued)
);
