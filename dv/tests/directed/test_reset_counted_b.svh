// One-cycle resets at and after the B of a write that has writes counted on its record

  localparam int COUNTED_CORE = 1;
  localparam int unsigned COUNTED_NOSNOOPS = 3;
  localparam int unsigned COUNTED_LATENCY = 100;
  localparam int unsigned COUNTED_LIMIT = 3000;
  localparam int unsigned COUNTED_TRAFFIC = 8;
  localparam int unsigned COUNTED_WACK_MIN = 16;
  localparam int unsigned COUNTED_WACK_MAX = 24;

  // Port watch
  longint unsigned counted_cycle = 0;
  bit counted_arm = 1'b0;
  int unsigned counted_target = 0;
  longint unsigned counted_b_cycle[$];
  int unsigned counted_b_trail[$];
  longint unsigned counted_wack_cycle[$];
  bit counted_low_wack = 1'b0;
  int unsigned counted_low_edges = 0;
  longint unsigned counted_low_cycle = 0;
  int unsigned counted_low_trail = 0;
  bit counted_reached = 1'b0;
  int unsigned counted_edge = 0;
  int unsigned counted_first_request[NUM_CORES];
  int unsigned counted_aw[NUM_CORES][16];
  int unsigned counted_b[NUM_CORES][16];
  int unsigned counted_stray = 0;

  // Writes of the core's port whose B is still to follow the B of another write
  function automatic int unsigned counted_trail();
    int unsigned sum;
    sum = 0;
    for (int r = 0; r < WRITE_RECORDS; r++) begin
      sum += 32'(u_dut.gen_core[COUNTED_CORE].u_ingress.u_write.trail_q[r]);
    end
    return sum;
  endfunction

  // Runs at the edge that samples rst_n low, before the block can react to it
  function automatic void counted_check_event();
    int unsigned seen;
    string why;
    seen = counted_b_cycle.size();
    why = "";
    if (seen != counted_target) begin
      why = $sformatf("%0d B handshakes of core %0d before it, %0d expected", seen, COUNTED_CORE,
                      counted_target);
    end else if (counted_low_cycle != counted_b_cycle[seen-1] + 1) begin
      why = $sformatf("last B at edge %0d, not the edge before", counted_b_cycle[seen-1]);
    end else if (counted_b_trail[COUNTED_NOSNOOPS-1] != 2) begin
      why = $sformatf("%0d writes counted at the B of the last WriteNoSnoop, the Evict and the WriteClean expected",
                      counted_b_trail[COUNTED_NOSNOOPS-1]);
    end else if (counted_low_trail == 0) begin
      why = "no write counted on any record of the port";
    end else if (counted_low_wack) begin
      why = "a WACK came at the same edge";
    end
    $display("rst_n low at edge %0d, %0d writes counted there, WACK %0b, B of core %0d at edges %p with %p counted, WACK at %p",
             counted_low_cycle, counted_low_trail, counted_low_wack, COUNTED_CORE,
             counted_b_cycle, counted_b_trail, counted_wack_cycle);
    if (why != "") begin
      tb_error($sformatf("reset at edge %0d missed the counted writes: %s", counted_low_cycle,
                         why));
    end else begin
      counted_reached = 1'b1;
    end
  endfunction

  // B handshakes of the core up to the reset, then the first request of every core after it
  // and every B after it, which must answer an AW taken since the reset
  always @(posedge clk) begin
    counted_cycle++;
    if (!rst_n) begin
      if (counted_arm) begin
        counted_low_edges++;
        if (counted_low_edges == 1) begin
          counted_low_cycle = counted_cycle;
          counted_low_trail = counted_trail();
          counted_low_wack = ace_wack[COUNTED_CORE];
          counted_check_event();
        end
      end
      counted_edge = 0;
      for (int c = 0; c < NUM_CORES; c++) begin
        counted_first_request[c] = 0;
        for (int id = 0; id < 16; id++) begin
          counted_aw[c][id] = 0;
          counted_b[c][id] = 0;
        end
      end
    end else begin
      counted_edge++;
      if (counted_arm && counted_low_edges == 0 && ace_bvalid[COUNTED_CORE] &&
          ace_bready[COUNTED_CORE]) begin
        counted_b_cycle.push_back(counted_cycle);
        counted_b_trail.push_back(counted_trail());
        if (ace_bid[COUNTED_CORE] != '0 || ace_bresp[COUNTED_CORE] != RESP_OKAY) begin
          tb_error($sformatf("core %0d: B %0d before the reset has BID %0d BRESP %02b, 0 and OKAY expected",
                             COUNTED_CORE, counted_b_cycle.size(), ace_bid[COUNTED_CORE],
                             ace_bresp[COUNTED_CORE]));
        end
      end
      if (counted_arm && counted_low_edges == 0 && ace_wack[COUNTED_CORE]) begin
        counted_wack_cycle.push_back(counted_cycle);
      end
      if (counted_arm && counted_low_edges > 0) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          if (counted_first_request[c] == 0 && (ace_arvalid[c] || ace_awvalid[c])) begin
            counted_first_request[c] = counted_edge;
          end
          if (ace_bvalid[c] && ace_bready[c]) begin
            if (counted_b[c][ace_bid[c]] >= counted_aw[c][ace_bid[c]]) begin
              counted_stray++;
              tb_error($sformatf("core %0d: B with BID %0d %0d edges after the reset answers no AW taken since",
                                 c, ace_bid[c], counted_edge));
            end
            counted_b[c][ace_bid[c]]++;
          end
          if (ace_awvalid[c] && ace_awready[c]) counted_aw[c][ace_awid[c]]++;
        end
      end
    end
  end

  // +at=b lowers rst_n for the edge right after the B of the last WriteNoSnoop, which has
  // the Evict and the WriteClean counted on its record. +at=trail lowers it for the edge
  // right after the B of the Evict, the first counted B.
  task automatic test_reset_counted_b();
    string at;
    fl2_tb_req setup[$];
    fl2_tb_req writes[$];
    fl2_tb_req reqs[$];
    fl2_tb_req write;
    txn_kind_e expected;
    addr_t nosnoop_lines[COUNTED_NOSNOOPS];
    addr_t evicted;
    addr_t cleaned;
    addr_t pool[$];
    addr_t addr;
    int reader;
    int unsigned target;
    int unsigned seen;
    int unsigned draw;
    longint unsigned start;
    bit issued;

    if (!$value$plusargs("at=%s", at)) at = "";
    if (at == "b") begin
      target = COUNTED_NOSNOOPS;
    end else if (at == "trail") begin
      target = COUNTED_NOSNOOPS + 1;
    end else begin
      tb_error($sformatf("+at=%s, b or trail expected", at));
      return;
    end
    @(posedge clk);
    set_backpressure(0);

    for (int i = 0; i < COUNTED_NOSNOOPS; i++) begin
      nosnoop_lines[i] = set_line(i, 20 + i, 32'h7A00 + i);
    end
    evicted = set_line(1, 30, 32'h7A10);
    cleaned = set_line(0, 31, 32'h7A11);
    $display("reset at %s: core %0d writes %p on AWID 0, then Evict %08h and WriteClean %08h",
             at, COUNTED_CORE, nosnoop_lines, evicted, cleaned);

    // One line clean and one dirty in core 1
    setup.push_back(l1_request(COUNTED_CORE, REQ_LOAD, evicted));
    setup.push_back(l1_request(COUNTED_CORE, REQ_STORE, cleaned, random_line(), '1));
    directed_wait_all(setup, COUNTED_LIMIT, "lines of core 1");
    wait_quiet();
    tb_check(l1_state(COUNTED_CORE, evicted) inside {L1_SC, L1_UC}, $sformatf(
             "core %0d holds %08h in %s, clean expected", COUNTED_CORE, evicted,
             state_name(l1_state(COUNTED_CORE, evicted))));
    tb_check(l1_state(COUNTED_CORE, cleaned) == L1_UD, $sformatf(
             "core %0d holds %08h in %s, UD expected", COUNTED_CORE, cleaned,
             state_name(l1_state(COUNTED_CORE, cleaned))));

    // The WriteNoSnoops miss and wait for memory, while the Evict and the WriteClean hit.
    // Core 1 gives its WACKs late, so that every one is still owed at the low edge. A WACK
    // sampled at that edge would end the hold of the counted writes by itself.
    u_mem.set_latency(COUNTED_LATENCY, COUNTED_LATENCY);
    l1[COUNTED_CORE].ack_delay_min = COUNTED_WACK_MIN;
    l1[COUNTED_CORE].ack_delay_max = COUNTED_WACK_MAX;
    counted_target = target;
    counted_arm = 1'b1;
    @(negedge clk);
    foreach (nosnoop_lines[i]) begin
      touch_line(addr_line(nosnoop_lines[i]));
      write = new;
      write.kind = REQ_WRITE_NOSNOOP;
      write.addr = nosnoop_lines[i];
      write.data = random_line();
      write.strb = '1;
      writes.push_back(write);
    end
    write = new;
    write.kind = REQ_EVICT;
    write.addr = evicted;
    writes.push_back(write);
    write = new;
    write.kind = REQ_CLEAN;
    write.addr = cleaned;
    writes.push_back(write);
    foreach (writes[k]) begin
      writes[k].core = COUNTED_CORE;
      writes[k].line = addr_line(writes[k].addr);
      writes[k].write_id = 0;
      expected = k < COUNTED_NOSNOOPS ? TX_WRITE_NOSNOOP :
          k == COUNTED_NOSNOOPS ? TX_EVICT : TX_WRITE_CLEAN;
      issued = l1[COUNTED_CORE].issue_now(writes[k]);
      tb_check(issued && writes[k].last_txn != null && writes[k].last_txn.kind == expected,
               $sformatf("write %0d to %08h not issued as %s", k, writes[k].addr,
                         txn_name(expected)));
    end

    // rst_n low for exactly the edge after the chosen B
    seen = 0;
    start = tb_cycle;
    while (seen < target) begin
      @(posedge clk);
      if (ace_bvalid[COUNTED_CORE] && ace_bready[COUNTED_CORE]) seen++;
      if (tb_cycle - start > COUNTED_LIMIT) begin
        tb_error($sformatf("%0d of %0d B of core %0d after %0d cycles", seen, target,
                           COUNTED_CORE, COUNTED_LIMIT));
        dump_outstanding();
        finish_test("writes not answered");
      end
    end
    reset_from_now(0);
    u_mem.set_latency(20, 60);
    l1[COUNTED_CORE].ack_delay_min = 0;
    l1[COUNTED_CORE].ack_delay_max = 0;
    set_ids(COUNTED_CORE, 0, 15, 1, 15);

    // Every core presents a request in the first cycle after the reset
    foreach (l1[c]) begin
      if (c == COUNTED_CORE) begin
        reqs.push_back(l1_request(c, REQ_STORE, cleaned, random_line(), '1));
      end else begin
        reqs.push_back(l1_request(c, REQ_LOAD, c < COUNTED_NOSNOOPS ? nosnoop_lines[c] :
                                  evicted));
      end
    end
    @(negedge clk);
    while (counted_edge < 3) @(posedge clk);
    tb_check(counted_low_edges == 1, $sformatf("rst_n sampled low at %0d edges, 1 expected",
                                               counted_low_edges));
    foreach (l1[c]) begin
      tb_check(counted_first_request[c] == 2, $sformatf(
               "core %0d: first request after the reset seen at edge %0d, edge 2 expected", c,
               counted_first_request[c]));
    end
    directed_wait_all(reqs, COUNTED_LIMIT, "requests in the first cycle after the reset");

    // The L1 lost the writes the reset cut
    foreach (writes[k]) begin
      if (k < int'(target)) begin
        tb_check(writes[k].done && !writes[k].aborted && !writes[k].error, $sformatf(
                 "write %0d to %08h had its B before the reset but is %s", k, writes[k].addr,
                 writes[k].aborted ? "aborted" : "not done"));
      end else begin
        tb_check(writes[k].aborted, $sformatf(
                 "write %0d to %08h not cut by the reset", k, writes[k].addr));
      end
    end

    // Traffic on the same lines and a few others
    pool.delete();
    foreach (nosnoop_lines[i]) pool.push_back(nosnoop_lines[i]);
    pool.push_back(evicted);
    pool.push_back(cleaned);
    for (int i = 0; i < 3; i++) pool.push_back(set_line(i, 40 + i, 32'h7A20 + i));
    reqs.delete();
    for (int k = 0; k < int'(COUNTED_TRAFFIC); k++) begin
      foreach (l1[c]) begin
        addr = pool[random_range(0, pool.size() - 1)];
        draw = random_range(0, 99);
        if (draw < 35) reqs.push_back(l1_request(c, REQ_LOAD, addr));
        else if (draw < 65) reqs.push_back(l1_request(c, REQ_STORE, addr, random_line(), '1));
        else if (draw < 80) reqs.push_back(l1_request(c, REQ_EVICT, addr));
        else if (draw < 90) reqs.push_back(l1_request(c, REQ_CLEAN, addr));
        else reqs.push_back(l1_request(c, REQ_WRITE_NOSNOOP, addr, random_line(), '1));
      end
    end
    directed_wait_all(reqs, COUNTED_LIMIT, "traffic after the reset");
    wait_quiet();

    // Every line reads back from a core that does not hold it
    reqs.delete();
    foreach (pool[k]) begin
      reader = -1;
      for (int c = NUM_CORES - 1; c >= 0; c--) if (l1_state(c, pool[k]) == L1_I) reader = c;
      if (reader < 0) begin
        $display("%08h held by every core, not read back", pool[k]);
        continue;
      end
      reqs.push_back(l1_request(reader, REQ_LOAD, pool[k]));
    end
    directed_wait_all(reqs, COUNTED_LIMIT, "reads after the traffic");
    wait_quiet();

    $display("B after the reset with no AW taken since: %0d, B of AWID 0 at core %0d: %0d",
             counted_stray, COUNTED_CORE, counted_b[COUNTED_CORE][0]);
    tb_check(counted_b[COUNTED_CORE][0] == 0, $sformatf(
             "core %0d: %0d B of AWID 0 after the reset, which only the cut writes used",
             COUNTED_CORE, counted_b[COUNTED_CORE][0]));
    tb_check(counted_reached, "the reset did not meet writes counted on a record");
  endtask
