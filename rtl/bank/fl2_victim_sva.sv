// Assertions on the write-back buffer, bound into fl2_victim
module fl2_victim_sva
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [WB_ENTRIES-1:0] valid,
    input logic [WB_ENTRIES-1:0] aw_sent,
    input logic [WB_ENTRIES-1:0] copied,
    input logic [WB_ENTRIES-1:0] failed,
    input line_addr_t line[WB_ENTRIES],
    input line_strb_t good[WB_ENTRIES],
    input logic alloc_valid,
    input logic [WB_COUNT_W-1:0] free_count,
    input logic line_write,
    input wb_idx_t line_write_entry,
    input logic beat_valid,
    input wb_idx_t beat_entry,
    input logic b_valid,
    input wb_idx_t b_id,
    input logic w_valid,
    input logic w_ready,
    input logic w_last,
    input logic aw_valid,
    input logic aw_ready,
    input wb_idx_t aw_id,
    input logic aw_work,
    input logic [WB_ENTRIES-1:0] work,
    input logic [WB_ENTRIES-1:0] aw_want,
    input logic aw_load,
    input wb_idx_t aw_pick
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // At most one write per line in flight
  for (genvar a = 0; a < WB_ENTRIES; a++) begin : gen_a
    for (genvar b = a + 1; b < WB_ENTRIES; b++) begin : gen_b
      assert property (!(valid[a] && valid[b] && aw_sent[a] && aw_sent[b] && line[a] == line[b]))
      else $error("write-back entries %0d and %0d write one line together", a, b);
    end
  end

  assert property (alloc_valid |-> free_count != '0)
  else $error("write-back entry allocated with none free");

  assert property (line_write |-> valid[line_write_entry] && !aw_sent[line_write_entry])
  else $error("line written into idle or sent entry %0d", line_write_entry);

  assert property (beat_valid |-> valid[beat_entry] && copied[beat_entry] && !aw_sent[beat_entry])
  else $error("snoop beat written into entry %0d out of turn", beat_entry);

  assert property (!(line_write && beat_valid))
  else $error("line and snoop beat written together");

  // A failed entry lacks some byte
  for (genvar e = 0; e < WB_ENTRIES; e++) begin : gen_entry
    assert property (valid[e] && copied[e] && failed[e] |-> !(&good[e]))
    else $error("write-back entry %0d marked failed with every byte good", e);
  end

  assert property (b_valid |-> valid[b_id] && aw_sent[b_id])
  else $error("B for entry %0d that sent no AW", b_id);

  // W never runs ahead of AW
  int unsigned aw_count;
  int unsigned w_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
    end else begin
      aw_count <= aw_count + 32'(aw_valid && aw_ready);
      w_count  <= w_count + 32'(w_valid && w_ready && w_last);
    end
  end

  assert property (w_valid |-> w_count < aw_count)
  else $error("W beat before its AW");

  // Request entries ahead of walker ones, with at most four passing a waiting walker entry
  logic walker_waiting;
  logic request_waiting;
  logic walker_picked;
  logic request_picked;
  int unsigned walker_passes;

  assign walker_waiting  = (aw_want & work) != '0;
  assign request_waiting = (aw_want & ~work) != '0;
  assign walker_picked   = aw_load && work[aw_pick];
  assign request_picked  = aw_load && !work[aw_pick];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walker_passes <= 0;
    end else if (walker_picked) begin
      walker_passes <= 0;
    end else if (request_picked && walker_waiting) begin
      walker_passes <= walker_passes + 1;
    end
  end

  assert property (aw_load |-> aw_want[aw_pick])
  else $error("AW loaded for entry %0d that has none to send", aw_pick);

  assert property (walker_picked && request_waiting |-> walker_passes >= WORK_AW_PASSES)
  else
    $error("walker entry %0d picked over a request entry after %0d passes", aw_pick, walker_passes);

  assert property (request_picked && walker_waiting |-> walker_passes < WORK_AW_PASSES)
  else
    $error(
        "request entry %0d picked while a walker entry had waited for %0d", aw_pick, walker_passes
    );

  // The master sorts AWs by this flag
  assert property (aw_valid |-> aw_work == work[aw_id])
  else $error("AW of entry %0d flagged as walker work %0b", aw_id, aw_work);

endmodule

bind fl2_victim fl2_victim_sva u_victim_sva (
    .clk(clk),
    .rst_n(rst_n),
    .valid(valid),
    .aw_sent(aw_sent),
    .copied(copied),
    .failed(failed),
    .line(line),
    .good(good),
    .alloc_valid(alloc.valid),
    .free_count(free_count),
    .line_write(line_write),
    .line_write_entry(line_write_entry),
    .beat_valid(beat_write.valid),
    .beat_entry(beat_write.entry),
    .b_valid(b_valid),
    .b_id(b_id),
    .w_valid(w_valid),
    .w_ready(w_ready),
    .w_last(w_last),
    .aw_valid(aw_valid),
    .aw_ready(aw_ready),
    .aw_id(aw_id),
    .aw_work(aw_work),
    .work(work),
    .aw_want(aw_want),
    .aw_load(aw_load),
    .aw_pick(aw_pick)
);
