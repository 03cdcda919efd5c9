// Assertions on one ingress port, bound into fl2_ingress
module fl2_ingress_sva
  import fl2_pkg::*;
#(
    parameter int unsigned PORT_ID = 0,
    // Cycles an accepted AR may wait for its first beat before we call it lost
    parameter int unsigned RESPONSE_BOUND = 50000
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // ACE port
    input logic arvalid,
    input logic arready,
    input logic [ACE_ID_W-1:0] arid,
    input logic rvalid,
    input logic rready,
    input logic [ACE_ID_W-1:0] rid,
    input beat_data_t rdata,
    input logic [3:0] rresp,
    input logic rlast,
    input logic rack,
    input logic awvalid,
    input logic awready,
    input logic [ACE_ID_W-1:0] awid,
    input logic [OFFSET_W-1:0] aw_offset,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [2:0] awsnoop,
    input logic [1:0] awdomain,
    input logic [1:0] awbar,
    input logic wready,
    input logic bvalid,
    input logic bready,
    input logic [ACE_ID_W-1:0] bid,
    input logic [1:0] bresp,
    input logic wack,

    // Bank side
    input logic req_valid,
    input logic req_ready,
    input req_t req,
    input logic [NUM_BANKS-1:0] rsp_valid,
    input rsp_t [NUM_BANKS-1:0] rsp,

    // Holds and snoop announce
    input logic [READ_SLOTS+WRITE_RECORDS-1:0] hold_valid,
    input line_addr_t [READ_SLOTS+WRITE_RECORDS-1:0] hold_line,
    input logic snoop_valid,
    input line_addr_t snoop_line,
    input logic hold_all,
    input logic snoop_issued,

    // CR handshakes on ACE and CRs taken by a bank
    input logic cr_given,
    input logic cr_taken,

    // Entries allocated by the handshakes, and a write record given back by a fold
    input slot_idx_t rd_alloc_slot,
    input slot_idx_t wr_alloc_buf,
    input logic wr_fold_valid,
    input logic [RECORD_W-1:0] wr_fold_buf,

    // Entry payloads and read slot states
    input logic [READ_SLOTS-1:0][ADDR_W-1:0] rd_addr,
    input op_e [READ_SLOTS-1:0] rd_op,
    input logic [WRITE_RECORDS-1:0][ADDR_W-1:0] wr_addr,
    input op_e [WRITE_RECORDS-1:0] wr_op,
    input logic [READ_SLOTS-1:0] rd_sendable,
    input logic [READ_SLOTS-1:0] rd_started,
    input logic [READ_SLOTS-1:0] rd_local_error
);

  localparam int unsigned HOLD_ENTRIES = READ_SLOTS + WRITE_RECORDS;
  localparam int unsigned IDS = 2 ** ACE_ID_W;

  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic b_fire;

  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;
  assign aw_fire = awvalid && awready;
  assign b_fire  = bvalid && bready;

  // Reset at the previous edge. Checks that read the previous cycle skip the first cycle
  // after a reset, because that sample predates it.
  logic was_reset;

  always_ff @(posedge clk) was_reset <= !rst_n;

  // Handshake stability
  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rid
  ) && $stable(
      rdata
  ) && $stable(
      rresp
  ) && $stable(
      rlast
  ))
  else $error("port %0d: R changed before its handshake", PORT_ID);

  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bid
  ) && $stable(
      bresp
  ))
  else $error("port %0d: B changed before its handshake", PORT_ID);

  // Only the behind bit of a waiting request may change, and only fall
  req_t req_fixed;

  always_comb begin
    req_fixed = req;
    req_fixed.behind = 1'b0;
  end

  req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req_fixed
  ) && (!req.behind || $past(
      req.behind
  )))
  else $error("port %0d: bank request changed before it was taken", PORT_ID);

  // Nothing accepted before the banks have initialised
  closed_until_init :
  assert property (@(posedge clk) !init_done |-> !arready && !awready && !wready)
  else $error("port %0d: ready before init_done", PORT_ID);

  quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !rvalid && !bvalid && !req_valid)
  else $error("port %0d: valid in the cycle after reset", PORT_ID);

  // R bursts are never interleaved
  logic in_burst_q;
  logic [ACE_ID_W-1:0] burst_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst_q <= 1'b0;
      burst_id_q <= '0;
    end else if (rvalid) begin
      in_burst_q <= !(r_fire && rlast);
      burst_id_q <= rid;
    end
  end

  r_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n) in_burst_q && rvalid |-> rid == burst_id_q)
  else $error("port %0d: R burst interleaved", PORT_ID);

  // Per-ID order. A read slot's started flag rises in the cycle after its first beat is
  // presented, which tells us which slot the burst belongs to.
  int unsigned ar_issued_q[IDS];
  int unsigned r_begun_q[IDS];
  int unsigned r_done_q[IDS];
  int unsigned aw_issued_q[IDS];
  int unsigned b_done_q[IDS];
  logic [READ_SLOTS-1:0][ACE_ID_W-1:0] slot_id_q;
  int unsigned slot_seq_q[READ_SLOTS];
  logic [READ_SLOTS-1:0] slot_open_q;
  logic [READ_SLOTS-1:0] slot_started_q;
  int unsigned slot_age_q[READ_SLOTS];
  logic [WRITE_RECORDS-1:0][ACE_ID_W-1:0] buf_id_q;
  int unsigned buf_seq_q[WRITE_RECORDS];
  logic r_first_q;
  logic [ACE_ID_W-1:0] r_first_id_q;
  int unsigned r_first_seq_q;
  logic b_first_q;
  logic [ACE_ID_W-1:0] b_first_id_q;
  int unsigned b_first_seq_q;
  logic b_presented_q;
  logic [HOLD_ENTRIES-1:0] hold_valid_q;
  logic [READ_SLOTS-1:0] rd_started_q;
  logic snoop_valid_q;
  line_addr_t snoop_line_q;
  int unsigned rack_owed_q;
  int unsigned wack_owed_q;

  // Writes folded onto the record ahead of them, by ID and AW sequence number, and the
  // kind of every B that still owes its WACK, in B order
  longint unsigned folded_q[$];
  bit b_trail_order_q[$];
  int unsigned trail_owed_q;
  logic b_first_trail_q;

  logic r_first;
  logic b_first;

  assign r_first = rvalid && !in_burst_q;
  assign b_first = bvalid && !b_presented_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        ar_issued_q[i] <= 0;
        r_begun_q[i] <= 0;
        r_done_q[i] <= 0;
        aw_issued_q[i] <= 0;
        b_done_q[i] <= 0;
      end
      slot_open_q <= '0;
      slot_started_q <= '0;
      for (int s = 0; s < READ_SLOTS; s++) slot_age_q[s] <= 0;
      r_first_q <= 1'b0;
      b_first_q <= 1'b0;
      b_presented_q <= 1'b0;
      b_first_trail_q <= 1'b0;
      folded_q.delete();
      b_trail_order_q.delete();
      trail_owed_q  <= 0;
      hold_valid_q  <= '0;
      rd_started_q <= '0;
      snoop_valid_q <= 1'b0;
      rack_owed_q   <= 0;
      wack_owed_q   <= 0;
    end else begin
      hold_valid_q  <= hold_valid;
      rd_started_q  <= rd_started;
      snoop_valid_q <= snoop_valid;
      snoop_line_q  <= snoop_line;

      if (ar_fire) begin
        ar_issued_q[arid] <= ar_issued_q[arid] + 1;
        slot_id_q[rd_alloc_slot] <= arid;
        slot_seq_q[rd_alloc_slot] <= ar_issued_q[arid];
        slot_open_q[rd_alloc_slot] <= 1'b1;
        slot_started_q[rd_alloc_slot] <= 1'b0;
        slot_age_q[rd_alloc_slot] <= 0;
      end
      for (int s = 0; s < READ_SLOTS; s++) begin
        if (slot_open_q[s] && !slot_started_q[s] && !(ar_fire && rd_alloc_slot == slot_idx_t'(s))) begin
          slot_age_q[s] <= slot_age_q[s] + 1;
        end
      end
      if (r_fire && rlast) begin
        r_done_q[rid] <= r_done_q[rid] + 1;
        rack_owed_q   <= rack_owed_q + 1 - (rack ? 1 : 0);
      end else if (rack) begin
        rack_owed_q <= rack_owed_q - 1;
      end

      r_first_q <= r_first;
      if (r_first) begin
        r_begun_q[rid] <= r_begun_q[rid] + 1;
        r_first_id_q   <= rid;
        r_first_seq_q  <= r_done_q[rid];
      end

      if (aw_fire) begin
        assert (int'(wr_alloc_buf) < WRITE_RECORDS && int'(rd_alloc_slot) < READ_SLOTS)
        else $error("port %0d: entry index out of range", PORT_ID);
        aw_issued_q[awid] <= aw_issued_q[awid] + 1;
        buf_id_q[wr_alloc_buf[RECORD_W-1:0]] <= awid;
        buf_seq_q[wr_alloc_buf[RECORD_W-1:0]] <= aw_issued_q[awid];
      end
      if (b_fire) begin
        b_done_q[bid] <= b_done_q[bid] + 1;
        wack_owed_q   <= wack_owed_q + 1 - (wack ? 1 : 0);
      end else if (wack) begin
        wack_owed_q <= wack_owed_q - 1;
      end
      b_presented_q <= bvalid && !bready;
      b_first_q <= b_first;
      if (b_first) begin
        b_first_id_q  <= bid;
        b_first_seq_q <= b_done_q[bid];
      end

      // A B for a folded write is a trail B. It must be OKAY, sent while hold_all is high
      // and no AC is on the channel, and no AC may come until the cycle after its WACK.
      begin
        bit trail_now;
        bit owed_head;
        int unsigned owed;
        int found;
        longint unsigned key;
        key   = {32'(bid), b_done_q[bid]};
        found = -1;
        foreach (folded_q[i]) if (folded_q[i] == key) found = i;
        trail_now = bvalid && found >= 0;
        if (b_first) b_first_trail_q <= trail_now;
        if (trail_now) begin
          assert (hold_all && !snoop_issued && bresp == RESP_OKAY)
          else
            $error(
                "port %0d: trail B for ID %0h with hold_all %0b, AC %0b, BRESP %0b",
                PORT_ID,
                bid,
                hold_all,
                snoop_issued,
                bresp
            );
        end
        assert (!((trail_now || trail_owed_q != 0) && snoop_issued))
        else $error("port %0d: AC between a trail B and its WACK", PORT_ID);
        owed = trail_owed_q;
        if (b_fire) begin
          b_trail_order_q.push_back(trail_now);
          if (trail_now) begin
            folded_q.delete(found);
            owed++;
          end
        end
        if (wack && b_trail_order_q.size() != 0) begin
          owed_head = b_trail_order_q.pop_front();
          if (owed_head) owed--;
        end
        trail_owed_q <= owed;
      end

      if (wr_fold_valid) begin
        folded_q.push_back({32'(buf_id_q[wr_fold_buf]), buf_seq_q[wr_fold_buf]});
      end

      for (int s = 0; s < READ_SLOTS; s++) begin
        if (rd_started[s] && !rd_started_q[s]) slot_started_q[s] <= 1'b1;
      end
    end
  end

  // Checks made in the cycle after a first beat or a B was presented
  always_ff @(posedge clk) begin
    if (rst_n) begin
      int unsigned rising;

      rising = 0;
      for (int s = 0; s < READ_SLOTS; s++) begin
        if (rd_started[s] && !rd_started_q[s]) begin
          rising++;
          assert (slot_open_q[s] && !slot_started_q[s])
          else $error("port %0d: read slot %0d started a second burst", PORT_ID, s);
          assert (slot_id_q[s] == r_first_id_q && slot_seq_q[s] == r_first_seq_q)
          else
            $error(
                "port %0d: R for ID %0h out of AR order (slot %0d is AR %0d, expected AR %0d)",
                PORT_ID,
                slot_id_q[s],
                s,
                slot_seq_q[s],
                r_first_seq_q
            );
        end
      end
      assert (rising == (r_first_q ? 1 : 0))
      else $error("port %0d: %0d reads started for %0d first beats", PORT_ID, rising, r_first_q);

      rising = 0;
      for (int b = 0; b < WRITE_RECORDS; b++) begin
        if (hold_valid[READ_SLOTS+b] && !hold_valid_q[READ_SLOTS+b]) begin
          rising++;
          assert (buf_id_q[b] == b_first_id_q && buf_seq_q[b] == b_first_seq_q)
          else $error("port %0d: B for ID %0h out of AW order", PORT_ID, buf_id_q[b]);
        end
      end
      assert (rising == ((b_first_q && !b_first_trail_q) ? 1 : 0))
      else
        $error(
            "port %0d: %0d write holds rose for %0d first B (trail %0b)",
            PORT_ID,
            rising,
            b_first_q,
            b_first_trail_q
        );

      // No response starts on a line while the snoop port announces it
      for (int e = 0; e < HOLD_ENTRIES; e++) begin
        if (hold_valid[e] && !hold_valid_q[e]) begin
          assert (!(snoop_valid_q && snoop_line_q == hold_line[e]))
          else $error("port %0d: response started on announced line %0h", PORT_ID, hold_line[e]);
        end
      end

      for (int s = 0; s < READ_SLOTS; s++) begin
        assert (slot_age_q[s] < RESPONSE_BOUND)
        else
          $error(
              "port %0d: read slot %0d got no response in %0d cycles", PORT_ID, s, RESPONSE_BOUND
          );
      end
    end
  end

  // Snoops of this core from AC to CR. An AC stays on the channel while snoop_issued is
  // high, which falls in the cycle after the handshake, and CRs come in AC order.
  line_addr_t cr_owed_q[$];
  logic snoop_issued_q;
  line_addr_t issued_line_q;
  logic [READ_SLOTS-1:0] slot_snoop_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cr_owed_q.delete();
      snoop_issued_q <= 1'b0;
      issued_line_q  <= '0;
    end else begin
      snoop_issued_q <= snoop_issued;
      issued_line_q  <= snoop_line;
      if (snoop_issued_q && !snoop_issued) cr_owed_q.push_back(issued_line_q);
      if (cr_given) begin
        assert (cr_owed_q.size() != 0)
        else $error("port %0d: CR with no snoop issued", PORT_ID);
        if (cr_owed_q.size() != 0) void'(cr_owed_q.pop_front());
      end
    end
  end

  always_comb begin
    for (int s = 0; s < READ_SLOTS; s++) begin
      slot_snoop_open[s] = (snoop_issued && snoop_line == hold_line[s])
          || (snoop_issued_q && !snoop_issued && issued_line_q == hold_line[s]);
      foreach (cr_owed_q[i]) if (cr_owed_q[i] == hold_line[s]) slot_snoop_open[s] = 1'b1;
    end
  end

  // A bank's response that waits only for R keeps its line from snoops until RACK. A
  // local SLVERR is left out, because the port does not know the lines of snoops that
  // have passed their AC handshake, so its burst may start while one waits for its CR.
  for (genvar s = 0; s < READ_SLOTS; s++) begin : gen_slot
    sendable_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_sendable[s] |=> rd_sendable[s] || rd_started[s])
    else $error("port %0d: sendable response of read slot %0d was discarded", PORT_ID, s);

    held_line_not_snooped :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rd_sendable[s] || rd_started[s]) && !rd_local_error[s] |-> !slot_snoop_open[s])
    else
      $error(
          "port %0d: snoop of line %0h issued while read slot %0d holds it",
          PORT_ID,
          hold_line[s],
          s
      );

    start_not_snooped :
    assert property (@(posedge clk) disable iff (!rst_n || was_reset)
        rd_started[s] && !rd_started_q[s] && !rd_local_error[s] |-> !$past(
        slot_snoop_open[s]
    ))
    else
      $error(
          "port %0d: read slot %0d started R while a snoop of its line waits for CR", PORT_ID, s
      );
  end

  // Never more R bursts than ARs, and RACK/WACK only when owed
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (r_fire && rlast) begin
        assert (r_done_q[rid] < ar_issued_q[rid])
        else $error("port %0d: more R bursts than ARs for ID %0h", PORT_ID, rid);
      end
      if (b_fire) begin
        assert (b_done_q[bid] < aw_issued_q[bid])
        else $error("port %0d: more B than AWs for ID %0h", PORT_ID, bid);
      end
      if (rack) begin
        assert (rack_owed_q != 0 || (r_fire && rlast))
        else $error("port %0d: RACK with no read to acknowledge", PORT_ID);
      end
      if (wack) begin
        assert (wack_owed_q != 0 || b_fire)
        else $error("port %0d: WACK with no write to acknowledge", PORT_ID);
      end
    end
  end

  // At most one request per line at the banks; a NACKed request stays there
  localparam int unsigned KEYS = READ_SLOTS + WRITE_RECORDS;

  logic [KEYS-1:0] at_bank_q;
  line_addr_t [KEYS-1:0] at_bank_line_q;
  int unsigned req_key;

  always_comb begin
    req_key = op_is_write(req.op) ? READ_SLOTS + int'(req.slot) : int'(req.slot);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at_bank_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (rsp_valid[b] && rsp[b].kind != RSP_NACK) begin
          at_bank_q[rsp[b].is_write?READ_SLOTS+int'(rsp[b].slot) : int'(rsp[b].slot)] <= 1'b0;
        end
      end
      if (req_valid && req_ready) begin
        for (int k = 0; k < KEYS; k++) begin
          assert (k == req_key || !(at_bank_q[k] && at_bank_line_q[k] == addr_line(req.addr)))
          else
            $error(
                "port %0d: second request for line %0h at the banks", PORT_ID, addr_line(req.addr)
            );
        end
        assert (at_bank_q[req_key] == req.replay)
        else $error("port %0d: entry %0d sent with replay %0b", PORT_ID, req_key, req.replay);
        assert (req.bank == addr_bank(req.addr))
        else $error("port %0d: request steered to the wrong bank", PORT_ID);
        at_bank_q[req_key] <= 1'b1;
        at_bank_line_q[req_key] <= addr_line(req.addr);
      end
    end
  end

  // A read request is marked behind exactly while an older read of its ID has not
  // presented its first beat. Bursts of one ID start in AR order, so that is while fewer
  // bursts of the ID have started than ARs came before it.
  logic req_older_unstarted;

  assign req_older_unstarted = r_begun_q[slot_id_q[req.slot]] < slot_seq_q[req.slot];

  req_behind_exact :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !op_is_write(
      req.op
  ) |-> req.behind == req_older_unstarted)
  else $error("port %0d: read of slot %0d sent with behind %0b", PORT_ID, req.slot, req.behind);

  // The payload registers copy the entry at load, which relies on the entry's address and
  // op staying as they are while it is loaded
  logic req_entry_match;

  always_comb begin
    if (op_is_write(req.op)) begin
      req_entry_match = int'(req.slot) < WRITE_RECORDS && req.addr == wr_addr[req.slot]
          && req.op == wr_op[req.slot];
    end else begin
      req_entry_match = int'(req.slot) < READ_SLOTS && req.addr == rd_addr[req.slot]
          && req.op == rd_op[req.slot];
    end
  end

  req_payload_of_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_entry_match && req.bank == addr_bank(
      req.addr
  ))
  else
    $error(
        "port %0d: request for %0h (%s) differs from its entry %0d",
        PORT_ID,
        req.addr,
        req.op.name(),
        req.slot
    );

  req_write_not_behind :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && op_is_write(
      req.op
  ) |-> !req.behind)
  else $error("port %0d: write sent as behind an older read", PORT_ID);

  // CR before a later write. A write may enter its bank only once the bank has taken
  // every CR of this core handshaken up to and including the cycle of the write's AW.
  int unsigned cr_given_count;
  int unsigned cr_taken_count;
  int unsigned cr_due[WRITE_RECORDS];
  logic write_enters;

  assign write_enters = req_valid && req_ready && op_is_write(req.op);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cr_given_count <= 0;
      cr_taken_count <= 0;
      for (int b = 0; b < WRITE_RECORDS; b++) cr_due[b] <= 0;
    end else begin
      cr_given_count <= cr_given_count + 32'(cr_given);
      cr_taken_count <= cr_taken_count + 32'(cr_taken);
      if (aw_fire) cr_due[wr_alloc_buf[RECORD_W-1:0]] <= cr_given_count + 32'(cr_given);
    end
  end

  cr_taken_after_given :
  assert property (@(posedge clk) disable iff (!rst_n)
      cr_taken_count + 32'(cr_taken) <= cr_given_count + 32'(cr_given))
  else $error("port %0d: a bank took a CR that was never given", PORT_ID);

  // The ingress keeps one flag per write entry, which relies on this
  cr_one_on_its_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      cr_given_count + 32'(cr_given) <= cr_taken_count + 32'(cr_taken) + 1)
  else $error("port %0d: two CRs on their way to the banks", PORT_ID);

  cr_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_enters |-> cr_taken_count >= cr_due[int'(req.slot)])
  else
    $error(
        "port %0d: write of entry %0d entered its bank before %0d earlier CRs were taken",
        PORT_ID,
        req.slot,
        cr_due[int'(req.slot)] - cr_taken_count
    );

  // Records and write buffers, followed from the ports. A write holds a record from its AW
  // until the hold of that record falls after its WACK or until it is folded, and a
  // supported write with data also holds a buffer until the bank answers it. The class is
  // decoded here on its own.
  logic aw_reserved;
  logic aw_needs_data;

  always_comb begin
    logic shareable;
    logic full_line;
    logic wrap_line;
    logic fits;
    int unsigned span_end;
    shareable = awdomain inside {2'b01, 2'b10};
    full_line = awlen == 8'(BEATS_PER_LINE - 1) && (1 << awsize) == BEAT_BYTES
        && awburst == BURST_INCR && aw_offset == '0;
    span_end = (int'(aw_offset) & ~((1 << awsize) - 1)) + (int'(awlen) + 1) * (1 << awsize);
    fits = awburst == BURST_INCR && (1 << awsize) <= BEAT_BYTES && span_end <= LINE_BYTES;
    wrap_line = awlen == 8'(BEATS_PER_LINE - 1) && (1 << awsize) == BEAT_BYTES
        && awburst == BURST_WRAP && aw_offset[$clog2(BEAT_BYTES)-1:0] == '0;
    aw_reserved = 1'b0;
    aw_needs_data = 1'b0;
    if (awbar == 2'b00) begin
      unique case (awsnoop)
        AWSNOOP_WRITE_NOSNOOP: aw_needs_data = !shareable && (fits || wrap_line);
        AWSNOOP_WRITE_CLEAN, AWSNOOP_WRITE_BACK: begin
          aw_reserved   = awdomain != DOMAIN_SYSTEM && full_line;
          aw_needs_data = aw_reserved;
        end
        AWSNOOP_EVICT: aw_reserved = shareable && full_line;
        default: ;
      endcase
    end
  end

  logic [WRITE_RECORDS-1:0] record_used_q;
  logic [WRITE_RECORDS-1:0] record_reserved_q;
  logic [WRITE_RECORDS-1:0] record_data_q;
  logic [WRITE_RECORDS-1:0] record_used;
  logic [WRITE_RECORDS-1:0] record_answered;
  int unsigned records_used;
  int unsigned others_used;
  int unsigned data_used;
  int unsigned others_data;
  logic aw_room;
  logic aw_room_other;

  always_comb begin
    records_used = 0;
    others_used = 0;
    data_used = 0;
    others_data = 0;
    for (int b = 0; b < WRITE_RECORDS; b++) begin
      record_used[b] = record_used_q[b]
          && !(hold_valid_q[READ_SLOTS+b] && !hold_valid[READ_SLOTS+b]);
      record_answered[b] = 1'b0;
      for (int k = 0; k < NUM_BANKS; k++) begin
        if (rsp_valid[k] && rsp[k].is_write && rsp[k].kind != RSP_NACK
            && int'(rsp[k].slot) == b) begin
          record_answered[b] = 1'b1;
        end
      end
      records_used += 32'(record_used[b]);
      others_used += 32'(record_used[b] && !record_reserved_q[b]);
      data_used += 32'(record_data_q[b]);
      others_data += 32'(record_data_q[b] && !record_reserved_q[b]);
    end
    aw_room = records_used < WRITE_RECORDS && (!aw_needs_data || data_used < WRITE_BUFS);
    aw_room_other = others_used < OTHER_WRITE_RECORDS
        && (!aw_needs_data || others_data < WRITE_BUFS - 1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_used_q <= '0;
      record_reserved_q <= '0;
      record_data_q <= '0;
    end else begin
      for (int b = 0; b < WRITE_RECORDS; b++) begin
        if (aw_fire && int'(wr_alloc_buf) == b) begin
          record_used_q[b] <= 1'b1;
          record_reserved_q[b] <= aw_reserved;
          record_data_q[b] <= aw_needs_data;
        end else begin
          record_used_q[b] <= record_used[b] && !(wr_fold_valid && int'(wr_fold_buf) == b);
          if (record_answered[b]) record_data_q[b] <= 1'b0;
        end
      end
    end
  end

  record_taken_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire |-> !record_used[int'(wr_alloc_buf[RECORD_W-1:0])])
  else $error("port %0d: write record %0d taken while in use", PORT_ID, wr_alloc_buf);

  buffer_only_while_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) (record_data_q & ~record_used) == '0)
  else $error("port %0d: a write buffer is held by a record that was freed", PORT_ID);

  // Only WriteBack, WriteClean and Evict may enter the share kept for them
  other_write_share :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire && !aw_reserved |-> aw_room_other)
  else
    $error(
        "port %0d: write of another class accepted with %0d records and %0d buffers held by its class",
        PORT_ID,
        others_used,
        others_data
    );

  write_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> aw_room)
  else $error("port %0d: write accepted with no free record or buffer", PORT_ID);

  // A write that has room is never held back, a WriteBack, WriteClean or Evict above all
  write_accepted_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && init_done && aw_room && (aw_reserved || aw_room_other) |-> awready)
  else
    $error(
        "port %0d: write held back with %0d records and %0d buffers in use",
        PORT_ID,
        records_used,
        data_used
    );

endmodule

bind fl2_ingress fl2_ingress_sva #(
    .PORT_ID(PORT_ID)
) u_ingress_sva (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .arvalid(ace.arvalid),
    .arready(ace.arready),
    .arid(ace.arid),
    .rvalid(ace.rvalid),
    .rready(ace.rready),
    .rid(ace.rid),
    .rdata(ace.rdata),
    .rresp(ace.rresp),
    .rlast(ace.rlast),
    .rack(ace.rack),
    .awvalid(ace.awvalid),
    .awready(ace.awready),
    .awid(ace.awid),
    .aw_offset(ace.awaddr[fl2_pkg::OFFSET_W-1:0]),
    .awlen(ace.awlen),
    .awsize(ace.awsize),
    .awburst(ace.awburst),
    .awsnoop(ace.awsnoop),
    .awdomain(ace.awdomain),
    .awbar(ace.awbar),
    .wready(ace.wready),
    .bvalid(ace.bvalid),
    .bready(ace.bready),
    .bid(ace.bid),
    .bresp(ace.bresp),
    .wack(ace.wack),
    .req_valid(req.valid),
    .req_ready(req.ready),
    .req(req.req),
    .rsp_valid(rsp.valid),
    .rsp(rsp.rsp),
    .hold_valid(hold.hold_valid),
    .hold_line(hold.hold_line),
    .snoop_valid(hold.snoop_valid),
    .snoop_line(hold.snoop_line),
    .hold_all(hold.hold_all),
    .snoop_issued(hold.snoop_issued),
    .cr_given(hold.cr_given),
    .cr_taken(hold.cr_taken),
    .rd_alloc_slot(rd_alloc_slot),
    .wr_alloc_buf(wr_alloc_buf),
    .wr_fold_valid(u_write.fold_fire),
    .wr_fold_buf(u_write.fold_from),
    .rd_addr(rd_addr),
    .rd_op(rd_op),
    .wr_addr(wr_addr),
    .wr_op(wr_op),
    .rd_sendable(u_read.slot_sendable),
    .rd_started(u_read.slot_started),
    .rd_local_error(u_read.local_error_q)
);
