// Random tests: weighted request mixes from every core on fixed line pools

  // Generator settings
  int unsigned gen_weight[REQ_RAW+1];
  int unsigned gen_requests = 200;
  int unsigned gen_in_flight = 6;
  int unsigned gen_gap_max = 6;
  int unsigned gen_full_line_pct = 30;
  int unsigned gen_make_unique_pct = 0;
  int unsigned gen_resets = 0;
  int unsigned gen_short_resets = 0;
  bit gen_pause_check = 1'b0;
  bit gen_paused = 1'b0;
  int unsigned gen_submitted = 0;
  addr_t gen_lines[$];
  int unsigned generators_running = 0;

  function automatic void gen_clear();
    foreach (gen_weight[i]) gen_weight[i] = 0;
    gen_lines.delete();
  endfunction

  // Line pools
  function automatic void pool_hot();
    gen_lines.push_back(make_addr(0, 3, 32'h11));
    gen_lines.push_back(make_addr(0, 3, 32'h22));
    gen_lines.push_back(make_addr(NUM_BANKS - 1, 3, 32'h11));
    gen_lines.push_back(make_addr(NUM_BANKS - 1, SETS_PER_BANK - 1, 32'h33));
  endfunction

  // More lines in each set than it has ways, so misses evict and back-invalidate
  function automatic void pool_conflict(int unsigned sets, int unsigned per_set);
    for (int unsigned s = 0; s < sets; s++) begin
      for (int unsigned t = 0; t < per_set; t++) begin
        gen_lines.push_back(make_addr(s % NUM_BANKS, 5 + s / NUM_BANKS, 32'h200 + 7 * t + s));
      end
    end
  endfunction

  function automatic void pool_wide(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      gen_lines.push_back(addr_t'($urandom_range(32'h000F_FFFF, 0)) & ~addr_t'(LINE_BYTES - 1));
    end
  endfunction

  function automatic req_kind_e pick_kind();
    int unsigned total;
    int unsigned draw;
    total = 0;
    foreach (gen_weight[i]) total += gen_weight[i];
    draw = random_range(0, total - 1);
    foreach (gen_weight[i]) begin
      if (draw < gen_weight[i]) return req_kind_e'(i);
      draw -= gen_weight[i];
    end
    return REQ_LOAD;
  endfunction

  // Store strobes: a whole line, one 64-bit word, or scattered bytes
  function automatic line_strb_t random_strobes();
    line_strb_t strb;
    if (chance(gen_full_line_pct)) return '1;
    if (chance(70)) return line_strb_t'(8'hFF) << (8 * random_range(0, WORDS_PER_LINE - 1));
    strb = {$urandom, $urandom};
    if (strb == '0) strb[random_range(0, LINE_BYTES - 1)] = 1'b1;
    return strb;
  endfunction

  // A legal NoSnoop shape inside the line
  function automatic void random_nosnoop_shape(fl2_tb_req req);
    int unsigned bytes;
    int unsigned offset;
    int unsigned aligned;
    int unsigned beats;
    if (chance(15)) begin
      req.burst = BURST_WRAP;
      req.size = 3'd4;
      req.len = 8'd3;
      req.addr = line_base(req.line) | addr_t'(BEAT_BYTES * random_range(0, 3));
      return;
    end
    req.burst = BURST_INCR;
    req.size = 3'(random_range(0, 4));
    bytes = 1 << req.size;
    offset = random_range(0, LINE_BYTES - 1);
    aligned = offset & ~(bytes - 1);
    beats = (LINE_BYTES - aligned) / bytes;
    if (beats > 8) beats = 8;
    req.len = 8'(random_range(0, beats - 1));
    req.addr = line_base(req.line) | addr_t'(chance(50) ? offset : aligned);
  endfunction

  // One of the malformed or unsupported requests of the specification
  function automatic fl2_tb_txn random_malformed(addr_t base);
    line_data_t data;
    data = random_line();
    case (random_range(0, 14))
      0: return ace_read_txn(base, ARSNOOP_READ_NOSNOOP, 2'b00, 8'd1, 3'd4, BURST_FIXED);
      1: return ace_read_txn(base + 48, ARSNOOP_READ_NOSNOOP, 2'b11, 8'd3, 3'd4, BURST_INCR);
      2: return ace_read_txn(base, ARSNOOP_READ_SHARED, 2'b01, 8'd1, 3'd4, BURST_INCR);
      3: return ace_read_txn(base, 4'b0000, 2'b01, 8'd3, 3'd4, BURST_INCR);
      4: return ace_read_txn(base, 4'b0010, 2'b10, 8'd3, 3'd4, BURST_INCR);
      5: return ace_read_txn(base, 4'b1110, 2'b01, 8'd0, 3'd4, BURST_INCR);
      6: return ace_read_txn(base, ARSNOOP_READ_SHARED, 2'b01, 8'd3, 3'd4, BURST_INCR, 2'b01);
      7: return ace_read_txn(base, ARSNOOP_CLEAN_UNIQUE, 2'b11, 8'd3, 3'd4, BURST_INCR);
      8: return ace_read_txn(base, ARSNOOP_READ_NOSNOOP, 2'b00, 8'd0, 3'd5, BURST_INCR);
      9: return ace_write_txn(base, 3'b000, 2'b01, 8'd3, 3'd4, BURST_INCR, data, '1);
      10: return ace_write_txn(base, AWSNOOP_WRITE_NOSNOOP, 2'b00, 8'd3, 3'd4, BURST_INCR, data,
                               '1, 2'b10);
      11: return ace_write_txn(base, AWSNOOP_WRITE_BACK, 2'b01, 8'd1, 3'd4, BURST_INCR, data, '1);
      12: return ace_write_txn(base + 32, AWSNOOP_WRITE_NOSNOOP, 2'b11, 8'd3, 3'd4, BURST_INCR,
                               data, '1);
      13: return ace_read_txn(base, ARSNOOP_READ_NOSNOOP, 2'b00, 8'd1, 3'd4, BURST_WRAP);
      default: return ace_write_txn(base, AWSNOOP_EVICT, 2'b00, 8'd3, 3'd4, BURST_INCR, data, '1);
    endcase
  endfunction

  function automatic fl2_tb_req random_request(int core);
    fl2_tb_req req;
    req_kind_e kind;
    addr_t addr;
    line_data_t data;
    line_strb_t strb;
    fl2_tb_txn txn;
    kind = pick_kind();
    addr = gen_lines[random_range(0, gen_lines.size() - 1)];
    if (kind == REQ_RAW) begin
      txn = random_malformed(addr);
      txn.lock = chance(10);
      return ace_raw_start(core, txn);
    end
    data = random_line();
    strb = random_strobes();
    if (kind == REQ_WRITE_NOSNOOP) strb = '1;
    req = l1_request(core, kind, addr, data, strb);
    if (kind == REQ_STORE) req.via_make_unique = req.strb == '1 && chance(gen_make_unique_pct);
    if (kind inside {REQ_READ_NOSNOOP, REQ_WRITE_NOSNOOP}) begin
      random_nosnoop_shape(req);
      if (kind == REQ_WRITE_NOSNOOP && chance(40)) req.strb = random_strobes();
    end
    return req;
  endfunction

  task automatic generate_requests(int core);
    fl2_tb_req live[$];
    for (int unsigned n = 0; n < gen_requests; n++) begin
      while (1) begin
        for (int i = live.size() - 1; i >= 0; i--) if (live[i].done) live.delete(i);
        if (live.size() < gen_in_flight && !in_reset && !gen_paused) break;
        @(posedge clk);
      end
      repeat (random_range(0, gen_gap_max)) @(posedge clk);
      while (gen_paused) @(posedge clk);
      live.push_back(random_request(core));
      gen_submitted++;
    end
    foreach (live[i]) l1_wait(live[i]);
    generators_running--;
  endtask

  task automatic reset_in_traffic();
    for (int unsigned n = 0; n < gen_resets; n++) begin
      wait_cycles(random_range(1500, 4000));
      if (generators_running == 0) break;
      $display("reset in traffic at cycle %0d", tb_cycle);
      apply_reset(random_range(1, 6));
    end
  endtask

  // Short resets: one or two low edges, each aimed at a kind of work in flight
  localparam int unsigned SHORT_RESET_AIMS = 4;
  localparam int unsigned SHORT_RESET_GAP_MIN = 200;
  localparam int unsigned SHORT_RESET_GAP_MAX = 800;
  localparam int unsigned SHORT_RESET_AIM_LIMIT = 2000;
  localparam int unsigned SHORT_RESET_ANSWER_LIMIT = 5000;

  typedef struct {
    int unsigned b_valid;
    int unsigned r_valid;
    int unsigned ac_valid;
    int unsigned snoops;
    int unsigned memory_writes;
    int unsigned memory_reads;
    int unsigned transactions;
  } short_reset_flight_t;

  bit short_reset_running = 1'b0;
  bit short_reset_watch = 1'b0;
  bit short_reset_was_high = 1'b1;
  short_reset_flight_t short_reset_flight;
  int unsigned short_reset_low_edges = 0;
  int unsigned short_reset_length = 0;
  int unsigned short_reset_high_edges = 0;
  logic [NUM_CORES-1:0] short_reset_first_cycle = '0;

  function automatic short_reset_flight_t short_reset_now();
    short_reset_flight_t flight;
    flight = '{default: 0};
    for (int c = 0; c < NUM_CORES; c++) begin
      flight.b_valid += ace_bvalid[c];
      flight.r_valid += ace_rvalid[c];
      flight.ac_valid += ace_acvalid[c];
      flight.snoops += l1[c].snoops.size();
      flight.transactions += l1[c].txn_count;
    end
    flight.memory_writes = u_mem.writes.size() + mem_awvalid;
    flight.memory_reads = u_mem.reads.size() + mem_arvalid;
    return flight;
  endfunction

  function automatic bit short_reset_has(int unsigned aim, short_reset_flight_t flight);
    case (aim)
      0: return flight.b_valid > 0;
      1: return flight.r_valid > 0;
      2: return flight.snoops + flight.ac_valid > 0;
      default: return flight.memory_writes > 0;
    endcase
  endfunction

  // Whether the aimed work will still be in flight at the next rising edge but one, seen
  // at a falling edge. A B or R counts only while it waits for its ready, because one
  // that is taken at the next edge is gone at the low edge.
  function automatic bit short_reset_coming(int unsigned aim);
    int unsigned snoops;
    case (aim)
      0: return |(ace_bvalid & ~ace_bready);
      1: return |(ace_rvalid & ~ace_rready);
      2: begin
        if (|ace_acvalid) return 1'b1;
        for (int c = 0; c < NUM_CORES; c++) begin
          snoops = l1[c].snoops.size();
          if (snoops > int'(ace_crvalid[c] && ace_crready[c])) return 1'b1;
        end
        return 1'b0;
      end
      default: return mem_awvalid || u_mem.writes.size() > int'(mem_bvalid && mem_bready);
    endcase
  endfunction

  function automatic string short_reset_edges(int unsigned count);
    if (count == 1) return "1 low edge";
    return $sformatf("%0d low edges", count);
  endfunction

  function automatic string short_reset_aim_name(int unsigned aim);
    case (aim)
      0: return "a B response";
      1: return "an R response";
      2: return "a snoop";
      default: return "a memory write";
    endcase
  endfunction

  // Low edges of each reset, and the ports with AR or AW valid at the second edge with
  // rst_n high, which is where the block samples the first cycle after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      short_reset_low_edges++;
      short_reset_high_edges = 0;
    end else begin
      if (short_reset_low_edges > 0) short_reset_length = short_reset_low_edges;
      short_reset_low_edges = 0;
      short_reset_high_edges++;
      if (short_reset_high_edges == 2) short_reset_first_cycle = ace_arvalid | ace_awvalid;
    end
  end

  // The falling edge after rst_n goes low shows what the first low edge meets
  always @(negedge clk) begin
    if (short_reset_watch && !rst_n && short_reset_was_high) begin
      short_reset_flight = short_reset_now();
    end
    short_reset_was_high = rst_n;
  end

  // A request that leaves an L1 in state I as a transaction, issued at once so that it
  // heads the queue of its channel. Started at the next edge instead, it can lose its turn
  // to two traffic requests that end inside the L1 (an Evict from I, for one). Its line
  // is one that the traffic never uses, because the shadow memory holds a NoSnoop write
  // back while another core acquires the same line.
  function automatic fl2_tb_req short_reset_access(int core, int unsigned round);
    fl2_tb_req req;
    req = new;
    req.core = core;
    req.addr = make_addr(random_range(0, NUM_BANKS - 1), random_range(0, SETS_PER_BANK - 1),
                         32'h3000 + NUM_CORES * round + core);
    req.line = addr_line(req.addr);
    req.data = random_line();
    req.strb = '1;
    case ((core + round) % 4)
      0: req.kind = REQ_LOAD;
      1: begin
        req.kind = REQ_STORE;
        req.strb = random_strobes();
      end
      2: req.kind = REQ_WRITE_NOSNOOP;
      default: req.kind = REQ_READ_NOSNOOP;
    endcase
    touch_line(req.line);
    tb_check(l1[core].issue_now(req), $sformatf(
             "short reset %0d: core %0d could not issue its request of the first cycle", round,
             core));
    return req;
  endfunction

  task automatic short_resets_in_traffic();
    int unsigned plan[$];
    int unsigned swap;
    int unsigned pick;
    int unsigned aim;
    int unsigned length;
    longint unsigned start;
    longint unsigned low_cycle;
    short_reset_flight_t flight;
    fl2_tb_req reqs[$];
    int unsigned made[3];
    int unsigned with_kind[3][SHORT_RESET_AIMS];
    int unsigned with_read[3];
    int unsigned with_nothing[3];
    int unsigned aim_met;
    bit anything;

    foreach (made[i]) begin
      made[i] = 0;
      with_read[i] = 0;
      with_nothing[i] = 0;
      for (int k = 0; k < SHORT_RESET_AIMS; k++) with_kind[i][k] = 0;
    end
    aim_met = 0;

    // Every aim with both lengths, in random order
    for (int n = 0; n < int'(gen_short_resets); n++) plan.push_back(n);
    for (int n = plan.size() - 1; n > 0; n--) begin
      pick = random_range(0, n);
      swap = plan[n];
      plan[n] = plan[pick];
      plan[pick] = swap;
    end

    foreach (plan[n]) begin
      aim = plan[n] % SHORT_RESET_AIMS;
      length = 1 + (plan[n] / SHORT_RESET_AIMS) % 2;
      wait_cycles(random_range(SHORT_RESET_GAP_MIN, SHORT_RESET_GAP_MAX));
      while (gen_paused) @(posedge clk);
      if (generators_running == 0) break;

      // The low edge comes two rising edges after apply_reset is called, so the aim is
      // looked for one cycle early and what the low edge met is taken separately
      start = tb_cycle;
      do @(negedge clk);
      while (!short_reset_coming(aim) && tb_cycle - start < SHORT_RESET_AIM_LIMIT);
      low_cycle = tb_cycle + 2;
      short_reset_watch = 1'b1;
      apply_reset(length - 1);
      short_reset_watch = 1'b0;

      // Requests in the step that releases reset reach the ports in the first cycle
      reqs.delete();
      for (int c = 0; c < NUM_CORES; c++) reqs.push_back(short_reset_access(c, n));
      do @(negedge clk); while (short_reset_high_edges < 2);

      flight = short_reset_flight;
      tb_check(short_reset_length == length, $sformatf(
               "short reset %0d: rst_n low for %0d edges, %0d intended", n, short_reset_length,
               length));
      tb_check(short_reset_first_cycle == '1, $sformatf(
               "short reset %0d: AR or AW valid in the first cycle after reset only on cores %b",
               n, short_reset_first_cycle));
      start = tb_cycle;
      foreach (reqs[i]) begin
        while (!reqs[i].done) begin
          if (tb_cycle - start > SHORT_RESET_ANSWER_LIMIT) begin
            tb_error($sformatf("short reset %0d: core %0d request of the first cycle not done after %0d cycles",
                               n, reqs[i].core, SHORT_RESET_ANSWER_LIMIT));
            dump_outstanding();
            finish_test("request after a short reset did not complete");
          end
          @(posedge clk);
        end
        tb_check(!reqs[i].aborted, $sformatf(
                 "short reset %0d: core %0d request of the first cycle aborted", n, reqs[i].core));
      end

      // Counts by length
      if (short_reset_length inside {1, 2}) begin
        made[short_reset_length]++;
        anything = 1'b0;
        for (int k = 0; k < SHORT_RESET_AIMS; k++) begin
          if (short_reset_has(k, flight)) begin
            with_kind[short_reset_length][k]++;
            anything = 1'b1;
          end
        end
        if (flight.memory_reads > 0) begin
          with_read[short_reset_length]++;
          anything = 1'b1;
        end
        if (!anything && flight.transactions == 0) with_nothing[short_reset_length]++;
      end
      if (short_reset_has(aim, flight)) aim_met++;
      $display("short reset %0d: %s from cycle %0d, aimed at %s (%0s): B valid on %0d cores, R valid on %0d, AC valid on %0d, %0d snoops outstanding, %0d memory writes and %0d reads in flight, %0d L1 transactions; first-cycle requests done by cycle %0d",
               n, short_reset_edges(short_reset_length), low_cycle, short_reset_aim_name(aim),
               short_reset_has(aim, flight) ? "met" : "missed", flight.b_valid, flight.r_valid,
               flight.ac_valid, flight.snoops, flight.memory_writes, flight.memory_reads,
               flight.transactions, tb_cycle);
    end

    for (int l = 1; l <= 2; l++) begin
      $display("short resets of %s: %0d, with %0d B, %0d R, %0d snoop, %0d memory write and %0d memory read in flight, %0d with nothing",
               short_reset_edges(l), made[l], with_kind[l][0], with_kind[l][1], with_kind[l][2], with_kind[l][3],
               with_read[l], with_nothing[l]);
    end
    $display("short resets: %0d of %0d met their aim", aim_met, made[1] + made[2]);
    tb_check(made[1] + made[2] == gen_short_resets, $sformatf(
             "traffic ended after %0d of %0d short resets", made[1] + made[2], gen_short_resets));
    tb_check(made[1] > 0, "no reset of one low edge was made");
    tb_check(made[2] > 0, "no reset of two low edges was made");
    for (int k = 0; k < SHORT_RESET_AIMS; k++) begin
      tb_check(with_kind[1][k] + with_kind[2][k] > 0,
               $sformatf("no short reset met %s in flight", short_reset_aim_name(k)));
    end
    short_reset_running = 1'b0;
  endtask

  task automatic run_generators();
    generators_running = NUM_CORES;
    for (int c = 0; c < NUM_CORES; c++) begin
      fork
        automatic int core = c;
        generate_requests(core);
      join_none
    end
    if (gen_resets > 0) begin
      fork
        reset_in_traffic();
      join_none
    end
    if (gen_short_resets > 0) begin
      short_reset_running = 1'b1;
      fork
        short_resets_in_traffic();
      join_none
    end
    // Halfway, everything drains and the L2 array is compared with the shadow memory
    if (gen_pause_check) begin
      fork
        begin
          while (gen_submitted < gen_requests * NUM_CORES / 2) @(posedge clk);
          gen_paused = 1'b1;
          wait_quiet();
          check_l2_contents("halfway");
          gen_paused = 1'b0;
        end
      join_none
    end
    while (generators_running > 0 || short_reset_running) @(posedge clk);
  endtask

  // Test table. A test sets the mix, the lines, the backpressure and the shapes, then runs
  // the generators; the final flush and compare follow in fl2_tb.
  task automatic run_random(input string name, output bit found);
    found = 1'b1;
    gen_clear();
    set_backpressure(1);
    case (name)
      // One transaction type each, with only what it needs to be legal
      "rand_read_shared": begin
        gen_weight[REQ_LOAD] = 6;
        gen_weight[REQ_DROP] = 4;
        pool_wide(40);
        pool_conflict(2, NUM_WAYS + 4);
      end
      "rand_read_unique": begin
        gen_weight[REQ_STORE] = 1;
        pool_hot();
        pool_conflict(1, NUM_WAYS + 2);
      end
      "rand_clean_unique": begin
        gen_weight[REQ_LOAD] = 5;
        gen_weight[REQ_UPGRADE] = 5;
        pool_hot();
        pool_wide(8);
      end
      "rand_make_unique": begin
        gen_weight[REQ_STORE] = 1;
        gen_full_line_pct = 100;
        gen_make_unique_pct = 100;
        pool_hot();
        pool_conflict(1, NUM_WAYS + 2);
      end
      "rand_read_nosnoop": begin
        gen_weight[REQ_READ_NOSNOOP] = 1;
        pool_hot();
        pool_wide(24);
      end
      "rand_write_nosnoop": begin
        gen_weight[REQ_WRITE_NOSNOOP] = 1;
        pool_hot();
        pool_wide(24);
      end
      "rand_write_back": begin
        gen_weight[REQ_STORE] = 5;
        gen_weight[REQ_EVICT] = 5;
        pool_hot();
        pool_wide(24);
      end
      "rand_write_clean": begin
        gen_weight[REQ_STORE] = 5;
        gen_weight[REQ_CLEAN] = 5;
        pool_hot();
        pool_wide(16);
      end
      "rand_evict": begin
        gen_weight[REQ_LOAD] = 5;
        gen_weight[REQ_EVICT] = 5;
        pool_hot();
        pool_wide(24);
      end
      "rand_clean_shared": begin
        gen_weight[REQ_STORE] = 4;
        gen_weight[REQ_LOAD] = 2;
        gen_weight[REQ_CLEAN_SHARED] = 4;
        pool_hot();
        pool_wide(16);
      end
      "rand_clean_invalid": begin
        gen_weight[REQ_STORE] = 4;
        gen_weight[REQ_LOAD] = 2;
        gen_weight[REQ_CLEAN_INVALID] = 4;
        pool_hot();
        pool_wide(16);
      end
      "rand_make_invalid": begin
        gen_weight[REQ_STORE] = 4;
        gen_weight[REQ_LOAD] = 3;
        gen_weight[REQ_MAKE_INVALID] = 3;
        pool_hot();
        pool_wide(16);
      end
      "rand_unsupported": begin
        gen_weight[REQ_RAW] = 4;
        gen_weight[REQ_LOAD] = 3;
        gen_weight[REQ_STORE] = 3;
        pool_hot();
        pool_wide(8);
      end

      // Refused requests alone must cause no snoop and no memory traffic
      "rand_unsupported_only": begin
        gen_weight[REQ_RAW] = 1;
        pool_hot();
        pool_wide(8);
        gen_requests = 60;
      end

      // Memory read errors: the requester gets SLVERR and nothing is allocated
      "rand_memory_errors": begin
        uc1_mix();
        set_allow_errors(1'b1);
        u_mem.set_error_rate(80, 0);
        pool_hot();
        pool_wide(24);
        pool_conflict(NUM_BANKS, NUM_WAYS + 2);
        gen_requests = 150;

        // Two lines fail every memory read, because at 8% a run of about 60 reads on the
        // small build can draw no error at all
        u_mem.add_read_error_line(addr_line(gen_lines[0]));
        u_mem.add_read_error_line(addr_line(gen_lines[gen_lines.size() - 1]));
      end

      // Use case 1: loads, stores, upgrades and evictions from every core
      "uc1_hot": begin
        uc1_mix();
        set_early_decisions(-1, 30);
        pool_hot();
        gen_requests = 300;
      end
      "uc1_conflict": begin
        uc1_mix();
        pool_conflict(2 * NUM_BANKS, NUM_WAYS + NUM_WAYS / 2);
        gen_requests = 300;
      end
      "uc1_all_types": begin
        uc1_mix();
        gen_weight[REQ_READ_NOSNOOP] = 3;
        gen_weight[REQ_WRITE_NOSNOOP] = 3;
        gen_weight[REQ_CLEAN_SHARED] = 2;
        gen_weight[REQ_CLEAN_INVALID] = 2;
        gen_weight[REQ_MAKE_INVALID] = 1;
        gen_weight[REQ_RAW] = 1;
        gen_make_unique_pct = 50;
        pool_hot();
        pool_conflict(NUM_BANKS, NUM_WAYS + 2);
        gen_requests = 300;
      end
      "uc1_backpressure": begin
        uc1_mix();
        set_early_decisions(-1, 30);
        gen_weight[REQ_READ_NOSNOOP] = 2;
        gen_weight[REQ_WRITE_NOSNOOP] = 2;
        gen_make_unique_pct = 30;
        set_backpressure(2);
        set_shapes(-1, 30, 12);
        pool_hot();
        pool_conflict(NUM_BANKS, NUM_WAYS + 2);
        gen_requests = 200;
      end
      "uc1_same_id": begin
        uc1_mix();
        gen_weight[REQ_READ_NOSNOOP] = 2;
        gen_weight[REQ_WRITE_NOSNOOP] = 2;
        set_ids(-1, 3, 3, 5, 5);
        pool_hot();
        pool_conflict(2, NUM_WAYS + 4);
        gen_requests = 250;
      end
      "uc1_wrap_quick_snoops": begin
        uc1_mix();
        set_backpressure(0);
        set_shapes(-1, 60, 16);
        gen_in_flight = 10;
        gen_gap_max = 1;
        pool_hot();
        pool_conflict(NUM_BANKS, NUM_WAYS + 2);
        gen_requests = 300;
      end
      "uc1_stress": begin
        uc1_mix();
        set_early_decisions(-1, 30);
        gen_weight[REQ_READ_NOSNOOP] = 4;
        gen_weight[REQ_WRITE_NOSNOOP] = 3;
        gen_weight[REQ_CLEAN_SHARED] = 2;
        gen_weight[REQ_CLEAN_INVALID] = 2;
        gen_weight[REQ_MAKE_INVALID] = 1;
        gen_make_unique_pct = 40;
        set_backpressure(2);
        set_snoop_delay(-1, 0, 40);
        set_ids(-1, 0, 1, 0, 1);
        set_shapes(-1, 40, 16);
        gen_in_flight = 14;
        gen_gap_max = 2;
        pool_hot();
        pool_conflict(NUM_BANKS, NUM_WAYS + 3);
        gen_requests = 300;
      end
      "uc1_reset": begin
        uc1_mix();
        gen_weight[REQ_WRITE_NOSNOOP] = 2;
        gen_resets = 3;
        pool_hot();
        pool_conflict(NUM_BANKS, NUM_WAYS + 2);
        gen_requests = 400;
      end

      // Resets of one or two low edges, with a request from every core in the first cycle
      // after each. AR and AW leave the L1 models without gaps, so those requests are on
      // the ports in that cycle.
      "uc1_reset_short": begin
        uc1_mix();
        gen_weight[REQ_WRITE_NOSNOOP] = 2;
        gen_short_resets = 2 * SHORT_RESET_AIMS;
        set_valid_gaps(-1, 0, 0, 10, 10, 10);
        pool_hot();
        pool_conflict(NUM_BANKS, NUM_WAYS + 2);
        gen_requests = 1200;
      end
      default: found = 1'b0;
    endcase
    if (!found) return;
    set_request_count();
    run_generators();
    if (name == "rand_unsupported_only") begin
      wait_quiet();
      for (int c = 0; c < NUM_CORES; c++) begin
        tb_check(l1[c].snoops_answered == 0,
                 $sformatf("core %0d was snooped %0d times by refused requests", c,
                           l1[c].snoops_answered));
      end
      tb_check(u_mem.read_count + u_mem.write_count == 0,
               $sformatf("refused requests caused %0d memory reads and %0d writes",
                         u_mem.read_count, u_mem.write_count));
    end
    if (name == "rand_memory_errors") begin
      tb_check(u_mem.read_error_count > 0, "no memory read error was injected");
      u_mem.set_error_rate(0, 0);
      u_mem.clear_error_lines();
    end
  endtask

  // +requests=N sets every test's request count per core. The cycle limit follows the
  // count unless +max_cycles gives one.
  localparam longint unsigned RANDOM_CYCLES_BASE = 20000;
  localparam longint unsigned RANDOM_CYCLES_PER_REQUEST = 100;

  function automatic void set_request_count();
    int unsigned value;
    if ($value$plusargs("requests=%d", value)) begin
      tb_check(value > 0, "+requests must be at least 1");
      gen_requests = value;
    end
    if (!$test$plusargs("max_cycles=")) begin
      max_cycles = RANDOM_CYCLES_BASE + RANDOM_CYCLES_PER_REQUEST * gen_requests;
    end
    $display("random: %0d requests per core, cycle limit %0d", gen_requests, max_cycles);
  endfunction

  function automatic void uc1_mix();
    gen_pause_check = 1'b1;
    gen_weight[REQ_LOAD] = 30;
    gen_weight[REQ_STORE] = 30;
    gen_weight[REQ_UPGRADE] = 10;
    gen_weight[REQ_EVICT] = 12;
    gen_weight[REQ_CLEAN] = 6;
    gen_weight[REQ_DROP] = 8;
  endfunction
