// Request write-backs against the write-backs of a retirement of a fully dirty way

  localparam int unsigned PRIORITY_LINES = 48;
  localparam int unsigned PRIORITY_IN_FLIGHT = 8;

  // Request write-backs a waiting walker write-back lets pass, and the entries of a bank that
  // internal work never takes
  localparam int unsigned PRIORITY_PASSES = 4;
  localparam int unsigned PRIORITY_REQUEST_ENTRIES = WB_ENTRIES / 2;

  // The memory takes an AW in about one cycle of seven, so request write-backs queue in the
  // banks and the walker's turn after four of them is used
  localparam int unsigned PRIORITY_AW_STALL = 85;

  // A bank loads its next AW when the master takes its previous one, which the master does
  // once its output register has handed the AW before it to the memory. The other spans are
  // generous because the port does not show them: a CleanShared accepted PRIORITY_AGE cycles
  // ago has reached its bank and claims an entry if one is free, and an entry freed by a B is
  // claimed and sealed within PRIORITY_SETTLE cycles.
  localparam int unsigned PRIORITY_TAKE = 2;
  localparam int unsigned PRIORITY_AGE = 128;
  localparam int unsigned PRIORITY_SETTLE = 64;

  // Memory B of each write ID, for the entries in flight
  mem_record_t priority_b_log[$];

  // Request lines with the cycles of their CleanShared AR, memory AW and memory B
  bit priority_lines[line_addr_t];
  longint unsigned priority_ar[line_addr_t];
  longint unsigned priority_aw[line_addr_t];
  longint unsigned priority_b[line_addr_t];

  always @(posedge clk) begin
    if (rst_n && reconfig_watch && mem_bvalid && mem_bready) begin
      priority_b_log.push_back('{tb_cycle, '0, mem_bid});
    end
  end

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

  // A request write-back of the bank was sealed and waiting at every cycle from first to last:
  // one of its CleanShareds was old and not yet on AW, and fewer request write-backs of the
  // bank than the entries kept for requests were between AW and B, so that CleanShared or
  // another one held an entry and was not yet on AW
  function automatic bit priority_request_waiting(int unsigned bank, longint unsigned first,
                                                  longint unsigned last);
    bit old_pending;
    int unsigned in_flight;
    if (first < PRIORITY_SETTLE + PRIORITY_AGE) return 1'b0;
    old_pending = 1'b0;
    foreach (priority_lines[line]) begin
      if (int'(addr_bank(line_base(line))) != int'(bank) || !priority_ar.exists(line) ||
          !priority_aw.exists(line)) continue;
      if (priority_ar[line] + PRIORITY_AGE <= first && priority_aw[line] > last) old_pending = 1'b1;
    end
    if (!old_pending) return 1'b0;
    for (longint unsigned at = first - PRIORITY_SETTLE; at <= last; at++) begin
      in_flight = 0;
      foreach (priority_lines[line]) begin
        if (int'(addr_bank(line_base(line))) != int'(bank) || !priority_aw.exists(line)) continue;
        if (priority_aw[line] <= at && (!priority_b.exists(line) || priority_b[line] > at)) begin
          in_flight++;
        end
      end
      if (in_flight >= PRIORITY_REQUEST_ENTRIES) return 1'b0;
    end
    return 1'b1;
  endfunction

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
    int unsigned request_inside;
    int unsigned pressed;
    int unsigned forbidden;
    int unsigned passes[NUM_BANKS];
    int previous[NUM_BANKS];
    longint unsigned chosen;
    int unsigned bank;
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
    priority_b_log.delete();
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
    u_mem.set_backpressure(0, 0, 0, 0, 0);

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
    foreach (mem_aw_log[i]) begin
      if (mem_aw_log[i].cycle < first || mem_aw_log[i].cycle > last) continue;
      if (request_line.exists(mem_aw_log[i].line)) request_inside++;
      else if (walker_line.exists(mem_aw_log[i].line)) walker_inside++;
    end

    // Lifetime of every request write-back: CleanShared AR, memory AW and memory B
    priority_lines = request_line;
    priority_ar.delete();
    priority_aw.delete();
    priority_b.delete();
    foreach (mem_aw_log[i]) begin
      if (!request_line.exists(mem_aw_log[i].line)) continue;
      priority_aw[mem_aw_log[i].line] = mem_aw_log[i].cycle;
      foreach (priority_b_log[j]) begin
        if (priority_b_log[j].id == mem_aw_log[i].id &&
            priority_b_log[j].cycle > mem_aw_log[i].cycle) begin
          priority_b[mem_aw_log[i].line] = priority_b_log[j].cycle;
          break;
        end
      end
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      foreach (priority_pool[c][i]) begin
        addr = priority_pool[c][i];
        if (ace_accept_cycle[c].exists(addr_line(addr))) begin
          priority_ar[addr_line(addr)] = ace_accept_cycle[c][addr_line(addr)];
        end
      end
    end

    // A walker AW breaks the rule only if a request write-back of its bank certainly waited
    // when the bank chose it, and fewer than four of them went since the bank's previous
    // walker AW. The master's own count is not visible at the port.
    pressed = 0;
    forbidden = 0;
    foreach (passes[b]) passes[b] = 0;
    foreach (previous[b]) previous[b] = -1;
    foreach (mem_aw_log[i]) begin
      bank = int'(addr_bank(line_base(mem_aw_log[i].line)));
      if (request_line.exists(mem_aw_log[i].line)) begin
        passes[bank]++;
      end else if (walker_line.exists(mem_aw_log[i].line)) begin
        chosen = previous[bank] > 0 ? mem_aw_log[previous[bank] - 1].cycle : 0;
        if (chosen > PRIORITY_TAKE &&
            priority_request_waiting(bank, chosen - PRIORITY_TAKE, mem_aw_log[i].cycle)) begin
          pressed++;
          if (passes[bank] < PRIORITY_PASSES) begin
            forbidden++;
            tb_error($sformatf("walker AW of line %08h (bank %0d) at cycle %0d after %0d request AWs of its bank, while a request write-back of the bank waited",
                               line_base(mem_aw_log[i].line), bank, mem_aw_log[i].cycle,
                               passes[bank]));
          end
        end
        passes[bank] = 0;
      end
      previous[bank] = i;
    end

    $display("retirement of a dirty way with %0d CleanShared write-backs from %0d cores (%0d in flight each) done after %0d cycles",
             NUM_CORES * PRIORITY_LINES, NUM_CORES, PRIORITY_IN_FLIGHT, cycles);
    $display("memory writes: %0d by the walker, %0d by requests, %0d others. From the first to the last request write-back (cycles %0d to %0d) %0d by requests and %0d by the walker.",
             walker_aws, request_aws, other_aws, first, last, request_inside, walker_inside);
    $display("%0d walker write-backs were chosen while a request write-back of their bank waited, %0d of them with fewer than %0d request write-backs of the bank since its previous walker write-back",
             pressed, forbidden, PRIORITY_PASSES);
    tb_check(request_aws == NUM_CORES * PRIORITY_LINES, $sformatf(
             "%0d request write-backs, %0d expected", request_aws, NUM_CORES * PRIORITY_LINES));
    tb_check(walker_aws == NUM_BANKS * SETS_PER_BANK, $sformatf(
             "%0d walker write-backs, %0d expected", walker_aws, NUM_BANKS * SETS_PER_BANK));
    tb_check(other_aws == 0, $sformatf("%0d memory writes of other lines", other_aws));
    tb_check(priority_b.num() == request_aws, $sformatf(
             "%0d of %0d request write-backs have a B", priority_b.num(), request_aws));
    tb_check(pressed >= NUM_BANKS, $sformatf(
             "only %0d walker write-backs were chosen while request write-backs of their bank waited, so the two hardly competed",
             pressed));
    recommission(RETIRE_WAY, 1'b0);
  endtask
