// Write-back buffer of one bank and its side of the AXI4 write channels
//
// An entry is allocated in P2 for a victim or a clean, receives the L2 copy of the line
// in P3 and any dirty snoop data beat by beat, and is sealed once every snoop of the
// line has answered. A sealed dirty entry sends its AW unless another entry of the
// same line is still waiting for its B, and W beats follow the AW order. A sealed clean
// entry is dropped without a write. Fills of a line with a pending entry are held by
// the MSHRs until the entry's B, which this module reports through wb_freed. Each entry
// keeps the bytes it holds good data for, and its W beats strobe only those, so memory
// keeps its own bytes where a clean line's copy failed. A dirty entry whose L2-dirty copy
// failed and whose missing bytes were not all rewritten is dropped, and its line is
// reported lost, as is the line of a write answered with an error.
module fl2_victim
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation in P2
    input wb_alloc_t alloc,
    output logic [WB_COUNT_W-1:0] free_count,
    output wb_idx_t free_idx,

    // Pending write-back lookup for a new fill
    input line_addr_t query_line,
    output logic query_hit,
    output wb_idx_t query_idx,

    // Lookup of a line whose only copy failed, for requests entering P1
    input line_addr_t failed_query_line,
    output logic failed_query_hit,

    // Data
    input logic line_write,
    input wb_idx_t line_write_entry,
    input line_data_t line_write_data,
    input line_strb_t line_write_good,
    input logic line_write_merge,
    input logic line_write_failed,
    input wb_beat_write_t beat_write,
    input logic merge_read,
    input wb_idx_t merge_entry,
    output line_data_t entry_line,
    output logic [WB_ENTRIES-1:0] copied,

    // Seal from the MSHRs
    input logic [WB_ENTRIES-1:0] seal,
    input logic [WB_ENTRIES-1:0] seal_dirty,

    // Completion
    output logic [WB_ENTRIES-1:0] freed,
    output logic b_notify,
    output mshr_idx_t b_notify_mshr,
    output logic write_error_event,
    output logic lost_valid,
    output line_addr_t lost_line,

    // Entries held by walker work
    input logic [WB_ENTRIES-1:0] work,

    // AXI write channels
    output logic aw_valid,
    input logic aw_ready,
    output wb_idx_t aw_id,
    output line_addr_t aw_line,
    output logic aw_work,
    output logic w_valid,
    input logic w_ready,
    output beat_data_t w_data,
    output logic [BEAT_BYTES-1:0] w_strb,
    output logic w_last,
    input logic b_valid,
    input wb_idx_t b_id,
    input logic [1:0] b_resp
);

  localparam int unsigned WQ_COUNT_W = $clog2(WB_ENTRIES + 1);

  function automatic line_strb_t beat_bytes(beat_idx_t beat);
    return line_strb_t'({BEAT_BYTES{1'b1}}) << (beat * BEAT_BYTES);
  endfunction

  logic [WB_ENTRIES-1:0] valid;
  logic [WB_ENTRIES-1:0] dirty;
  logic [WB_ENTRIES-1:0] sealed;
  logic [WB_ENTRIES-1:0] aw_sent;
  logic [WB_ENTRIES-1:0] notify;
  logic [WB_ENTRIES-1:0] failed;
  line_addr_t line[WB_ENTRIES];
  mshr_idx_t owner[WB_ENTRIES];
  line_strb_t good[WB_ENTRIES];

  // Free entries
  always_comb begin
    free_count = '0;
    free_idx   = '0;
    for (int e = int'(WB_ENTRIES) - 1; e >= 0; e--) begin
      if (!valid[e]) free_idx = wb_idx_t'(e);
    end
    for (int unsigned e = 0; e < WB_ENTRIES; e++) begin
      free_count += WB_COUNT_W'(!valid[e]);
    end
  end

  // Entries retiring this cycle
  logic [WB_ENTRIES-1:0] drop_clean;
  logic [WB_ENTRIES-1:0] b_done;
  logic [WB_ENTRIES-1:0] drop_failed;
  logic [WB_ENTRIES-1:0] lost_ready;
  logic lost_drop;
  wb_idx_t lost_pick;
  logic b_error;

  always_comb begin
    for (int unsigned e = 0; e < WB_ENTRIES; e++) begin
      drop_clean[e] = valid[e] && sealed[e] && copied[e] && !dirty[e];
      lost_ready[e] = valid[e] && sealed[e] && copied[e] && dirty[e] && failed[e]
          && !aw_sent[e];
      b_done[e] = b_valid && b_id == wb_idx_t'(e);
    end
    lost_pick = '0;
    for (int e = int'(WB_ENTRIES) - 1; e >= 0; e--) begin
      if (lost_ready[e]) lost_pick = wb_idx_t'(e);
    end
  end

  // A failed entry is dropped in a cycle without a B, so one lost line is reported at a time
  assign b_error = b_valid && (b_resp inside {RESP_SLVERR, RESP_DECERR});
  assign lost_drop = lost_ready != '0 && !b_valid;
  assign drop_failed = lost_drop ? WB_ENTRIES'(1) << lost_pick : '0;
  assign freed = drop_clean | b_done | drop_failed;

  // A fill of a line is held while an entry of that line lives past this cycle
  always_comb begin
    query_hit = 1'b0;
    query_idx = '0;
    for (int unsigned e = 0; e < WB_ENTRIES; e++) begin
      if (valid[e] && !freed[e] && line[e] == query_line) begin
        query_hit = 1'b1;
        query_idx = wb_idx_t'(e);
      end
    end
  end

  // Until it is dropped, a failed dirty entry answers for the lost-line list
  always_comb begin
    failed_query_hit = 1'b0;
    for (int unsigned e = 0; e < WB_ENTRIES; e++) begin
      failed_query_hit |= valid[e] && dirty[e] && failed[e] && line[e] == failed_query_line;
    end
  end

  // AW choice: at most one write per line in flight
  localparam int unsigned PASSES_W = $clog2(WORK_AW_PASSES + 1);

  logic [WB_ENTRIES-1:0] aw_want;
  logic [WB_ENTRIES-1:0] aw_want_work;
  logic [WB_ENTRIES-1:0] aw_choice;
  logic work_turn;
  logic [PASSES_W-1:0] work_passed;
  logic aw_any;
  wb_idx_t aw_pick;
  wb_idx_t aw_pointer;
  logic aw_load;

  always_comb begin
    for (int unsigned e = 0; e < WB_ENTRIES; e++) begin
      aw_want[e] = valid[e] && sealed[e] && copied[e] && dirty[e] && !failed[e] && !aw_sent[e];
      for (int unsigned f = 0; f < WB_ENTRIES; f++) begin
        if (f != e && valid[f] && aw_sent[f] && line[f] == line[e]) begin
          aw_want[e] = 1'b0;
        end
      end
    end
  end

  // Request write-backs go first, and a waiting walker entry gets the AW after
  // WORK_AW_PASSES of them, so a retirement still ends under heavy write traffic
  assign aw_want_work = aw_want & work;
  assign work_turn = aw_want_work != '0
      && ((aw_want & ~work) == '0 || work_passed == PASSES_W'(WORK_AW_PASSES));
  assign aw_choice = work_turn ? aw_want_work : aw_want & ~work;

  always_comb begin
    aw_any  = 1'b0;
    aw_pick = '0;
    for (int unsigned k = 0; k < WB_ENTRIES; k++) begin
      wb_idx_t e;
      e = aw_pointer + wb_idx_t'(k);
      if (aw_choice[e] && !aw_any) begin
        aw_any  = 1'b1;
        aw_pick = e;
      end
    end
  end

  assign aw_load = aw_any && (!aw_valid || aw_ready);

  // W order queue
  wb_idx_t wq[WB_ENTRIES];
  logic [WB_W-1:0] wq_head;
  logic [WB_W-1:0] wq_tail;
  logic [WQ_COUNT_W-1:0] wq_count;
  logic wq_push;
  logic wq_pop;

  assign wq_push = aw_valid && aw_ready;

  // Beat RAMs, one per beat of the line so a whole line is written in one cycle
  logic [BEATS_PER_LINE-1:0] ram_wr_en;
  wb_idx_t ram_wr_addr;
  beat_data_t ram_wr_data[BEATS_PER_LINE];
  logic [BEATS_PER_LINE-1:0] ram_rd_en;
  beat_data_t ram_rd_data[BEATS_PER_LINE];

  always_comb begin
    for (int unsigned b = 0; b < BEATS_PER_LINE; b++) begin
      ram_wr_en[b]   = line_write || (beat_write.valid && beat_write.beat == beat_idx_t'(b));
      ram_wr_data[b] = line_write ? line_write_data[b*BEAT_W+:BEAT_W] : beat_write.data;
    end
    ram_wr_addr = line_write ? line_write_entry : beat_write.entry;
  end

  // W beat reads feed a two-entry output queue
  beat_idx_t rd_beat;
  logic rd_inflight;
  beat_idx_t rd_inflight_beat;
  logic [BEAT_BYTES-1:0] rd_inflight_strb;
  logic [1:0] out_count;
  beat_data_t out_data[2];
  logic [BEAT_BYTES-1:0] out_strb[2];
  logic out_last[2];
  logic out_head;
  logic rd_issue;
  logic out_pop;

  assign out_pop = w_valid && w_ready;
  assign rd_issue = wq_count != '0 && !merge_read
      && (2'(out_count) + 2'(rd_inflight) - 2'(out_pop)) < 2'd2;
  assign wq_pop = rd_issue && rd_beat == beat_idx_t'(BEATS_PER_LINE - 1);

  always_comb begin
    for (int unsigned b = 0; b < BEATS_PER_LINE; b++) begin
      ram_rd_en[b] = merge_read || (rd_issue && rd_beat == beat_idx_t'(b));
    end
  end

  for (genvar b = 0; b < BEATS_PER_LINE; b++) begin : gen_beat_ram
    fl2_sram_2p #(
        .DEPTH(WB_ENTRIES),
        .WIDTH(BEAT_W)
    ) u_beat_ram (
        .clk(clk),
        .rd_en(ram_rd_en[b]),
        .rd_addr(merge_read ? merge_entry : wq[wq_head]),
        .rd_data(ram_rd_data[b]),
        .wr_en(ram_wr_en[b]),
        .wr_addr(ram_wr_addr),
        .wr_data(ram_wr_data[b])
    );
  end

  // Whole entry for a merge, read in P1 and held for P3
  logic merge_capture;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_capture <= 1'b0;
    end else begin
      merge_capture <= merge_read;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_capture) begin
      for (int unsigned b = 0; b < BEATS_PER_LINE; b++) begin
        entry_line[b*BEAT_W+:BEAT_W] <= ram_rd_data[b];
      end
    end
  end

  assign w_valid = out_count != '0;
  assign w_data  = out_data[out_head];
  assign w_strb  = out_strb[out_head];
  assign w_last  = out_last[out_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_beat <= '0;
      rd_inflight <= 1'b0;
      rd_inflight_beat <= '0;
      out_count <= '0;
      out_head <= 1'b0;
    end else begin
      rd_inflight <= rd_issue;
      rd_inflight_beat <= rd_beat;
      if (rd_issue) begin
        rd_beat <= rd_beat + 1'b1;
      end
      out_count <= out_count + 2'(rd_inflight) - 2'(out_pop);
      if (out_pop) begin
        out_head <= !out_head;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_issue) begin
      rd_inflight_strb <= good[wq[wq_head]][rd_beat*BEAT_BYTES+:BEAT_BYTES];
    end
    if (rd_inflight) begin
      out_data[out_head^out_count[0]] <= ram_rd_data[rd_inflight_beat];
      out_strb[out_head^out_count[0]] <= rd_inflight_strb;
      out_last[out_head^out_count[0]] <= rd_inflight_beat == beat_idx_t'(BEATS_PER_LINE - 1);
    end
  end

  // Entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      dirty <= '0;
      sealed <= '0;
      copied <= '0;
      aw_sent <= '0;
      notify <= '0;
      failed <= '0;
      aw_valid <= 1'b0;
      aw_pointer <= '0;
      work_passed <= '0;
      wq_head <= '0;
      wq_tail <= '0;
      wq_count <= '0;
    end else begin
      for (int unsigned e = 0; e < WB_ENTRIES; e++) begin
        if (freed[e]) begin
          valid[e]   <= 1'b0;
          sealed[e]  <= 1'b0;
          copied[e]  <= 1'b0;
          aw_sent[e] <= 1'b0;
          dirty[e]   <= 1'b0;
        end
        if (seal[e]) begin
          sealed[e] <= 1'b1;
          dirty[e]  <= dirty[e] || seal_dirty[e];
        end
      end
      if (line_write) begin
        copied[line_write_entry] <= 1'b1;
      end

      // A failed copy of an L2-dirty line is good again once merged writes and snoop data
      // have covered every byte it lacked
      if (line_write) begin
        failed[line_write_entry] <= line_write_merge ? failed[line_write_entry]
            && !(&(good[line_write_entry] | line_write_good)) : line_write_failed;
      end
      if (beat_write.valid) begin
        failed[beat_write.entry] <= failed[beat_write.entry]
            && !(&(good[beat_write.entry] | beat_bytes(beat_write.beat)));
      end
      if (alloc.valid) begin
        valid[free_idx]   <= 1'b1;
        dirty[free_idx]   <= alloc.dirty;
        sealed[free_idx]  <= alloc.sealed;
        copied[free_idx]  <= 1'b0;
        aw_sent[free_idx] <= 1'b0;
        notify[free_idx]  <= alloc.notify;
        failed[free_idx]  <= 1'b0;
      end

      if (aw_load) begin
        aw_valid <= 1'b1;
        aw_sent[aw_pick] <= 1'b1;
        aw_pointer <= aw_pick + wb_idx_t'(1);
        if (work_turn) begin
          work_passed <= '0;
        end else if (aw_want_work != '0) begin
          work_passed <= work_passed + PASSES_W'(1);
        end
      end else if (aw_ready) begin
        aw_valid <= 1'b0;
      end

      if (wq_push) begin
        wq_tail <= wq_tail + 1'b1;
      end
      if (wq_pop) begin
        wq_head <= wq_head + 1'b1;
      end
      wq_count <= wq_count + WQ_COUNT_W'(wq_push) - WQ_COUNT_W'(wq_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc.valid) begin
      line[free_idx]  <= alloc.line;
      owner[free_idx] <= alloc.mshr;
    end
    if (line_write) begin
      good[line_write_entry] <= line_write_good | (line_write_merge ? good[line_write_entry] : '0);
    end else if (beat_write.valid) begin
      good[beat_write.entry] <= good[beat_write.entry] | beat_bytes(beat_write.beat);
    end
    if (aw_load) begin
      aw_id   <= aw_pick;
      aw_line <= line[aw_pick];
      aw_work <= work_turn;
    end
    if (wq_push) begin
      wq[wq_tail] <= aw_id;
    end
  end

  // A dropped entry completes its owner as a B would
  assign b_notify = (b_valid && notify[b_id]) || (lost_drop && notify[lost_pick]);
  assign b_notify_mshr = lost_drop ? owner[lost_pick] : owner[b_id];
  assign write_error_event = b_error;

  assign lost_valid = b_error || lost_drop;
  assign lost_line = b_error ? line[b_id] : line[lost_pick];

endmodule
