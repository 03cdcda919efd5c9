// Request write-backs against the write-backs of a retirement of a fully dirty way

  localparam int unsigned PRIORITY_LINES = 48;
  localparam int unsigned PRIORITY_IN_FLIGHT = 8;
  localparam int unsigned PRIORITY_PASSES = 4;

  // The memory takes an AW in about one cycle of seven, so write-backs queue in the banks.
  // Its B comes early, so a bank gets its request entries back soon enough for five of them
  // to wait behind one walker write-back. With the usual 20 to 60 cycles each bank took the
  // walker's turn over waiting requests at most twice per run.
  localparam int unsigned PRIORITY_AW_STALL = 85;
  localparam int unsigned PRIORITY_LATENCY_MIN = 20;
  localparam int unsigned PRIORITY_LATENCY_MAX = 24;

  // Priority watch at both arbiters, built from the entries and the bank offers. A write-back
  // waits at its bank from the cycle its entry is sealed with its data in and no other write
  // of its line is in flight, and at the master while its bank offers it. Index NUM_BANKS
  // stands for the master.
  typedef struct {
    int unsigned requests;
    int unsigned walkers;
    int unsigned passes;
    int unsigned turns;
    int unsigned free;
    int unsigned forbidden;
  } priority_count_t;

  localparam int unsigned PRIORITY_MASTER = NUM_BANKS;

  bit priority_on = 1'b0;
  priority_count_t priority_count[NUM_BANKS + 1];
  int unsigned priority_streak[NUM_BANKS + 1];

  function automatic string priority_arbiter(int unsigned arbiter);
    return arbiter == PRIORITY_MASTER ? "the AXI master" : $sformatf("bank %0d", arbiter);
  endfunction

  // One grant against the rule. The streak counts the request write-backs granted while a
  // walker write-back waited, since the arbiter last granted a walker write-back.
  function automatic void priority_grant(int unsigned arbiter, bit walker, bit request_waiting,
                                         bit walker_waiting);
    if (walker) begin
      priority_count[arbiter].walkers++;
      if (!request_waiting) begin
        priority_count[arbiter].free++;
      end else if (priority_streak[arbiter] >= PRIORITY_PASSES) begin
        priority_count[arbiter].turns++;
      end else begin
        priority_count[arbiter].forbidden++;
        tb_error($sformatf("%s granted a walker write-back over a waiting request write-back after %0d passes",
                           priority_arbiter(arbiter), priority_streak[arbiter]));
      end
      priority_streak[arbiter] = 0;
      return;
    end
    priority_count[arbiter].requests++;
    if (!walker_waiting) return;
    if (priority_streak[arbiter] >= PRIORITY_PASSES) begin
      priority_count[arbiter].forbidden++;
      tb_error($sformatf("%s granted a request write-back while a walker write-back waited after %0d passes",
                         priority_arbiter(arbiter), priority_streak[arbiter]));
    end
    priority_count[arbiter].passes++;
    priority_streak[arbiter]++;
  endfunction

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_priority_bank
    logic [WB_ENTRIES-1:0] waiting_before;
    logic [WB_ENTRIES-1:0] walker_before;
    logic free_before;

    // A bank grants in the cycle before its AW register shows the entry
    always @(posedge clk) begin
      logic [WB_ENTRIES-1:0] waiting;
      int unsigned granted;
      for (int e = 0; e < WB_ENTRIES; e++) begin
        waiting[e] = u_dut.gen_bank[b].u_bank.u_victim.valid[e] &&
            u_dut.gen_bank[b].u_bank.u_victim.sealed[e] &&
            u_dut.gen_bank[b].u_bank.u_victim.copied[e] &&
            u_dut.gen_bank[b].u_bank.u_victim.dirty[e] &&
            !u_dut.gen_bank[b].u_bank.u_victim.failed[e] &&
            !u_dut.gen_bank[b].u_bank.u_victim.aw_sent[e];
        for (int f = 0; f < WB_ENTRIES; f++) begin
          if (f != e && u_dut.gen_bank[b].u_bank.u_victim.valid[f] &&
              u_dut.gen_bank[b].u_bank.u_victim.aw_sent[f] &&
              u_dut.gen_bank[b].u_bank.u_victim.line[f] ==
              u_dut.gen_bank[b].u_bank.u_victim.line[e]) begin
            waiting[e] = 1'b0;
          end
        end
      end
      if (!rst_n || !priority_on) begin
        free_before <= 1'b0;
      end else begin
        if (free_before && u_dut.mem_bus.aw_valid[b]) begin
          granted = int'(u_dut.mem_bus.aw_id[b]);
          if (!waiting_before[granted]) begin
            tb_error($sformatf("bank %0d granted write-back entry %0d, which did not wait", b,
                               granted));
          end
          priority_grant(b, walker_before[granted], (waiting_before & ~walker_before) != '0,
                         (waiting_before & walker_before) != '0);
        end else if (free_before && waiting_before != '0) begin
          tb_error($sformatf("bank %0d left its write-back entries %b waiting with its AW register free",
                             b, waiting_before));
        end
        free_before <= !u_dut.mem_bus.aw_valid[b] || u_dut.mem_bus.aw_ready[b];
      end
      waiting_before <= waiting;
      walker_before <= u_dut.gen_bank[b].u_bank.u_victim.work;
    end
  end

  always @(posedge clk) begin
    logic [NUM_BANKS-1:0] walker;
    logic [NUM_BANKS-1:0] request;
    if (rst_n && priority_on) begin
      walker  = u_dut.mem_bus.aw_valid & u_dut.mem_bus.aw_work;
      request = u_dut.mem_bus.aw_valid & ~u_dut.mem_bus.aw_work;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!u_dut.mem_bus.aw_valid[b] || !u_dut.mem_bus.aw_ready[b]) continue;
        priority_grant(PRIORITY_MASTER, walker[b], request != '0, walker != '0);
      end
    end
  end

  function automatic void priority_clear();
    foreach (priority_count[a]) begin
      priority_count[a] = '{0, 0, 0, 0, 0, 0};
      priority_streak[a] = 0;
    end
  endfunction

  addr_t priority_pool[NUM_CORES][$];
  int unsigned priority_running = 0;

  // CleanShared of L2-dirty lines that no L1 holds, so each one is a request write-back
  task automatic priority_core(int core);
    fl2_tb_req live[$];
    int unsigned next;
    next = 0;
    while (next < priority_pool[core].size() || live.size() > 0) begin
      for (int i = live.size() - 1; i >= 0; i--) begin
        if (!live[i].done) continue;
        tb_check(!live[i].error, $sformatf("CleanShared of %08h from core %0d failed",
                                           live[i].addr, core));
        live.delete(i);
      end
      if (next < priority_pool[core].size() && live.size() < PRIORITY_IN_FLIGHT) begin
        live.push_back(l1_request(core, REQ_CLEAN_SHARED, priority_pool[core][next]));
        next++;
      end
      @(posedge clk);
    end
    priority_running--;
  endtask

  task automatic test_retire_write_priority();
    fl2_tb_req reqs[$];
    bit walker_line[line_addr_t];
    bit request_line[line_addr_t];
    bit written_back[line_addr_t];
    longint unsigned cycles;
    longint unsigned first;
    longint unsigned last;
    logic [31:0] status;
    int unsigned walker_aws;
    int unsigned request_aws;
    int unsigned other_aws;
    int unsigned walker_inside;
    int unsigned request_inside;
    int unsigned bank_writes[NUM_BANKS];
    int unsigned bank_turns;
    int unsigned granted;
    addr_t addr;

    reconfig_setup();

    // Every line of the way to retire is dirty, and every core has its own L2-dirty lines
    // elsewhere that it holds no copy of
    retire_prepare();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int s = 0; s < SETS_PER_BANK; s++) walker_line[addr_line(make_addr(b, s, 32'h2_0000 + s))] = 1'b1;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      priority_pool[c].delete();
      for (int i = 0; i < PRIORITY_LINES; i++) begin
        addr = make_addr(i % NUM_BANKS, (5 * i + c) % SETS_PER_BANK, 32'h5_0000 + 256 * c + i);
        priority_pool[c].push_back(addr);
        request_line[addr_line(addr)] = 1'b1;
        reqs.push_back(l1_request(c, REQ_STORE, addr, random_line(), '1));
        reqs.push_back(l1_request(c, REQ_EVICT, addr));
      end
    end
    directed_wait_all(reqs, 50000, "dirty lines for the request write-backs");
    wait_quiet();
    foreach (request_line[line]) begin
      tb_check(l2_dirty(line_base(line)) && l2_way(line_base(line)) != int'(RETIRE_WAY), $sformatf(
               "%08h is not L2-dirty outside way %0d", line_base(line), RETIRE_WAY));
    end

    // Every core cleans its lines while the walker writes the way back
    reconfig_logs_clear();
    priority_clear();
    priority_on = 1'b1;
    u_mem.set_latency(PRIORITY_LATENCY_MIN, PRIORITY_LATENCY_MAX);
    u_mem.set_backpressure(0, PRIORITY_AW_STALL, 0, 0, 0);
    retire_start(RETIRE_WAY);
    priority_running = NUM_CORES;
    for (int c = 0; c < NUM_CORES; c++) begin
      fork
        automatic int core = c;
        priority_core(core);
      join_none
    end
    retire_finish(30000, 1'b0, status, cycles);
    while (priority_running > 0) @(posedge clk);
    wait_quiet();
    priority_on = 1'b0;
    u_mem.set_backpressure(0, 0, 0, 0, 0);
    u_mem.set_latency(20, 60);

    // Memory writes, and the stretch from the first to the last request write-back
    walker_aws = 0;
    request_aws = 0;
    other_aws = 0;
    first = 0;
    last = 0;
    foreach (mem_aw_log[i]) begin
      if (request_line.exists(mem_aw_log[i].line)) begin
        request_aws++;
        written_back[mem_aw_log[i].line] = 1'b1;
        if (first == 0) first = mem_aw_log[i].cycle;
        last = mem_aw_log[i].cycle;
      end else if (walker_line.exists(mem_aw_log[i].line)) begin
        walker_aws++;
      end else begin
        other_aws++;
      end
    end
    walker_inside = 0;
    request_inside = 0;
    foreach (mem_aw_log[i]) begin
      if (mem_aw_log[i].cycle < first || mem_aw_log[i].cycle > last) continue;
      if (request_line.exists(mem_aw_log[i].line)) request_inside++;
      else if (walker_line.exists(mem_aw_log[i].line)) walker_inside++;
    end

    foreach (bank_writes[b]) bank_writes[b] = 0;
    foreach (mem_aw_log[i]) bank_writes[addr_bank(line_base(mem_aw_log[i].line))]++;
    bank_turns = 0;
    foreach (priority_count[a]) begin
      if (a < PRIORITY_MASTER) bank_turns += priority_count[a].turns;
      $display("%s: %0d request write-backs passed a waiting walker write-back, %0d walker write-backs were granted over waiting request write-backs after %0d passes and %0d with none waiting, %0d grants broke the rule",
               priority_arbiter(a), priority_count[a].passes, priority_count[a].turns,
               PRIORITY_PASSES, priority_count[a].free, priority_count[a].forbidden);
    end
    $display("retirement of a dirty way with %0d CleanShared write-backs from %0d cores (%0d in flight each) done after %0d cycles",
             NUM_CORES * PRIORITY_LINES, NUM_CORES, PRIORITY_IN_FLIGHT, cycles);
    $display("memory writes: %0d by the walker, %0d by requests, %0d others. From the first to the last request write-back (cycles %0d to %0d) %0d by requests and %0d by the walker.",
             walker_aws, request_aws, other_aws, first, last, request_inside, walker_inside);

    tb_check(request_aws == NUM_CORES * PRIORITY_LINES && written_back.num() == request_aws,
             $sformatf("%0d request write-backs of %0d lines, %0d expected", request_aws,
                       written_back.num(), NUM_CORES * PRIORITY_LINES));
    tb_check(walker_aws == NUM_BANKS * SETS_PER_BANK, $sformatf(
             "%0d walker write-backs, %0d expected", walker_aws, NUM_BANKS * SETS_PER_BANK));
    tb_check(other_aws == 0, $sformatf("%0d memory writes of other lines", other_aws));

    // Every write-back was seen at both arbiters, and the walker's turn came at both
    foreach (priority_count[a]) begin
      granted = priority_count[a].requests + priority_count[a].walkers;
      tb_check(granted == (a < PRIORITY_MASTER ? bank_writes[a] : mem_aw_log.size()), $sformatf(
               "%s granted %0d write-backs, %0d memory writes", priority_arbiter(a), granted,
               a < PRIORITY_MASTER ? bank_writes[a] : mem_aw_log.size()));
    end
    tb_check(bank_turns > 0, "no bank granted a walker write-back over a waiting request write-back");
    tb_check(priority_count[PRIORITY_MASTER].turns > 0,
             "the AXI master granted no walker write-back over a waiting request write-back");
    recommission(RETIRE_WAY, 1'b0);
  endtask
