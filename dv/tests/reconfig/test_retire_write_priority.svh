// Request write-backs against the write-backs of a retirement of a fully dirty way

  localparam int unsigned PRIORITY_LINES = 48;
  localparam int unsigned PRIORITY_IN_FLIGHT = 8;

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
    longint unsigned cycles;
    longint unsigned first;
    longint unsigned last;
    logic [31:0] status;
    int unsigned walker_aws;
    int unsigned request_aws;
    int unsigned other_aws;
    int unsigned walker_inside;
    int unsigned walker_after;
    int unsigned request_inside;
    int unsigned bound;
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

    // Memory writes from the first to the last request write-back
    walker_aws = 0;
    request_aws = 0;
    other_aws = 0;
    first = 0;
    last = 0;
    foreach (mem_aw_log[i]) begin
      if (request_line.exists(mem_aw_log[i].line)) begin
        request_aws++;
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
    walker_after = 0;
    foreach (mem_aw_log[i]) begin
      if (mem_aw_log[i].cycle > last && walker_line.exists(mem_aw_log[i].line)) walker_after++;
      if (mem_aw_log[i].cycle < first || mem_aw_log[i].cycle > last) continue;
      if (request_line.exists(mem_aw_log[i].line)) request_inside++;
      else if (walker_line.exists(mem_aw_log[i].line)) walker_inside++;
    end

    // While request write-backs wait, a walker write-back goes only after four of them have
    // passed it at the master. A walker AW already on the bus, and one per bank at the edges
    // of the window, may come on top of that.
    bound = request_inside / 4 + NUM_BANKS + 1;
    $display("retirement of a dirty way with %0d CleanShared write-backs from %0d cores (%0d in flight each) done after %0d cycles",
             NUM_CORES * PRIORITY_LINES, NUM_CORES, PRIORITY_IN_FLIGHT, cycles);
    $display("memory writes: %0d by the walker, %0d by requests, %0d others. From the first to the last request write-back (cycles %0d to %0d) %0d by requests and %0d by the walker (at most %0d allowed), and %0d by the walker after that.",
             walker_aws, request_aws, other_aws, first, last, request_inside, walker_inside, bound,
             walker_after);
    tb_check(request_aws == NUM_CORES * PRIORITY_LINES, $sformatf(
             "%0d request write-backs, %0d expected", request_aws, NUM_CORES * PRIORITY_LINES));
    tb_check(walker_aws == NUM_BANKS * SETS_PER_BANK, $sformatf(
             "%0d walker write-backs, %0d expected", walker_aws, NUM_BANKS * SETS_PER_BANK));
    tb_check(other_aws == 0, $sformatf("%0d memory writes of other lines", other_aws));
    tb_check(walker_after > 0, "the walk wrote nothing after the last request write-back, so it may not have competed with them");
    tb_check(walker_inside <= bound, $sformatf(
             "%0d walker write-backs went among %0d request write-backs, at most %0d allowed",
             walker_inside, request_inside, bound));
    recommission(RETIRE_WAY, 1'b0);
  endtask
