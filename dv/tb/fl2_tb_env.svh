// Testbench environment included in fl2_tb: the calls tests make
//
// A failed check calls tb_error(), and a test passes only if tb_errors and the memory and
// APB models' error counts are zero at the end. Unless a test clears end_flush, every line
// is then written back, cleaned out of the L2 and compared with the shadow memory.

  // Agents and reference model
  fl2_tb_shadow shadow;
  fl2_tb_l1 l1[NUM_CORES];

  // Test settings
  string current_test;
  int unsigned test_seed = 1;
  longint unsigned max_cycles = 400000;
  longint unsigned idle_limit = 6000;
  longint unsigned age_limit = 12000;
  bit end_flush = 1'b1;
  bit inclusion_check = 1'b1;
  int unsigned sweep_interval = 0;
  string case_dir = "tests/cases";

  // Reset and watchdog state
  bit in_reset = 1'b0;
  bit reset_seen = 1'b0;
  int unsigned cycles_since_reset = 0;
  bit traffic_since_reset = 1'b0;
  longint unsigned reset_progress = 0;
  bit test_finished = 1'b0;

  function automatic void setup_env();
    int unsigned value;
    string text;
    if ($value$plusargs("seed=%d", value)) test_seed = value;
    if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
    if ($value$plusargs("idle_limit=%d", value)) idle_limit = value;
    if ($value$plusargs("age_limit=%d", value)) age_limit = value;
    if ($value$plusargs("sweep_interval=%d", value)) sweep_interval = value;
    if ($value$plusargs("case_dir=%s", text)) case_dir = text;
    if ($value$plusargs("error_print_limit=%d", value)) tb_error_print_limit = value;
    if ($value$plusargs("trace=%h", value)) trace_lines[addr_line(addr_t'(value))] = 1'b1;
    if ($test$plusargs("trace_all")) trace_all = 1'b1;
    shadow = new;
    for (int c = 0; c < NUM_CORES; c++) l1[c] = new(c, shadow);
    u_mem.set_seeds(test_seed, test_seed + 32'h1000);
    u_apb.set_seed(test_seed);
    build_tag_columns();
    build_data_columns();
  endfunction

  function automatic void tb_check(bit condition, string message);
    if (!condition) tb_error(message);
  endfunction

  function automatic int unsigned error_count();
    return tb_errors + u_mem.error_count() + u_apb.error_count();
  endfunction

  function automatic longint unsigned transaction_count();
    longint unsigned total;
    total = 0;
    for (int c = 0; c < NUM_CORES; c++) total += l1[c].transactions;
    return total;
  endfunction

  // Address of a line from its bank, set and tag
  function automatic addr_t make_addr(int unsigned bank, int unsigned set, int unsigned tag);
    addr_t addr;
    addr = '0;
    addr[ADDR_W-1-:TAG_W] = TAG_W'(tag);
    addr[OFFSET_W+BANK_BITS+:SET_W] = SET_W'(set);
    if (NUM_BANKS > 1) addr[OFFSET_W+:BANK_W] = BANK_W'(bank);
    return addr;
  endfunction

  function automatic void touch_line(line_addr_t line);
    if (!shadow.known(line)) shadow.touch(line, u_mem.read_line(line));
  endfunction

  // Requests of an L1, started at once and finished later
  function automatic fl2_tb_req l1_request(int core, req_kind_e kind, addr_t addr,
                                           line_data_t data = '0, line_strb_t strb = '0);
    fl2_tb_req req;
    req = new;
    req.kind = kind;
    req.core = core;
    req.addr = addr;
    req.line = addr_line(addr);
    req.data = data;
    req.strb = strb;
    if (in_reset) begin
      req.aborted = 1'b1;
      req.done = 1'b1;
      return req;
    end
    l1[core].submit(req);
    return req;
  endfunction

  // Waits until the request is done, or until its transaction was taken by the block
  task automatic l1_wait(fl2_tb_req req);
    while (!req.done) @(posedge clk);
  endtask

  task automatic l1_wait_accepted(fl2_tb_req req);
    while (!req.accepted && !req.done) @(posedge clk);
  endtask

  function automatic l1_state_e l1_state(int core, addr_t addr);
    return l1[core].get_state(addr_line(addr));
  endfunction

  // Load: a hit reads the L1 copy, a miss sends ReadShared. Returns the whole line.
  task automatic l1_load(input int core, input addr_t addr, output line_data_t data);
    fl2_tb_req req;
    req = l1_request(core, REQ_LOAD, addr);
    l1_wait(req);
    data = req.result;
  endtask

  // Store of the bytes of data (line layout) whose strobe is set. A unique copy is written
  // at once, a shared one is upgraded with CleanUnique, a missing one read with ReadUnique.
  task automatic l1_store(input int core, input addr_t addr, input line_data_t data,
                          input line_strb_t strb);
    fl2_tb_req req;
    req = l1_request(core, REQ_STORE, addr, data, strb);
    l1_wait(req);
  endtask

  // Store of one 64-bit word at an 8-byte aligned address
  task automatic l1_store_word(input int core, input addr_t addr, input logic [63:0] value);
    line_data_t data;
    line_strb_t strb;
    data = '0;
    data[64*addr[OFFSET_W-1:3]+:64] = value;
    strb = line_strb_t'(8'hFF) << (8 * addr[OFFSET_W-1:3]);
    l1_store(core, addr, data, strb);
  endtask

  // Full-line store through MakeUnique unless the copy is already unique
  task automatic l1_make_unique(input int core, input addr_t addr, input line_data_t data);
    fl2_tb_req req;
    req = l1_request(core, REQ_STORE, addr, data, '1);
    req.via_make_unique = 1'b1;
    l1_wait(req);
  endtask

  // CleanUnique from SC or SD, ReadUnique from I, nothing if already unique
  task automatic l1_upgrade(input int core, input addr_t addr);
    fl2_tb_req req;
    req = l1_request(core, REQ_UPGRADE, addr);
    l1_wait(req);
  endtask

  // WriteBack of a dirty copy, Evict of a clean one, nothing from I
  task automatic l1_evict(input int core, input addr_t addr);
    fl2_tb_req req;
    req = l1_request(core, REQ_EVICT, addr);
    l1_wait(req);
  endtask

  // WriteClean of a dirty copy, which the L1 keeps clean
  task automatic l1_clean(input int core, input addr_t addr);
    fl2_tb_req req;
    req = l1_request(core, REQ_CLEAN, addr);
    l1_wait(req);
  endtask

  // Silent drop of a clean copy, no transaction
  task automatic l1_drop(input int core, input addr_t addr);
    fl2_tb_req req;
    req = l1_request(core, REQ_DROP, addr);
    l1_wait(req);
  endtask

  // NoSnoop read and write of any legal shape. The L1 first gives up its own copy of the
  // line (drop or WriteBack), because it must not hold a line it reads or writes this way.
  task automatic l1_read_nosnoop(input int core, input addr_t addr, input logic [7:0] len,
                                 input logic [2:0] size, input logic [1:0] burst,
                                 output line_data_t data);
    fl2_tb_req req;
    req = l1_request(core, REQ_READ_NOSNOOP, addr);
    req.len = len;
    req.size = size;
    req.burst = burst;
    l1_wait(req);
    data = req.result;
  endtask

  task automatic l1_write_nosnoop(input int core, input addr_t addr, input logic [7:0] len,
                                  input logic [2:0] size, input logic [1:0] burst,
                                  input line_data_t data, input line_strb_t strb);
    fl2_tb_req req;
    req = l1_request(core, REQ_WRITE_NOSNOOP, addr, data, strb);
    req.len = len;
    req.size = size;
    req.burst = burst;
    l1_wait(req);
  endtask

  // Cache maintenance by address. CleanShared is sent from I or a clean copy (a dirty one is
  // first cleaned with WriteClean), CleanInvalid and MakeInvalid only from I.
  task automatic l1_clean_shared(input int core, input addr_t addr);
    fl2_tb_req req;
    req = l1_request(core, REQ_CLEAN_SHARED, addr);
    l1_wait(req);
  endtask

  task automatic l1_clean_invalid(input int core, input addr_t addr);
    fl2_tb_req req;
    req = l1_request(core, REQ_CLEAN_INVALID, addr);
    l1_wait(req);
  endtask

  task automatic l1_make_invalid(input int core, input addr_t addr);
    fl2_tb_req req;
    req = l1_request(core, REQ_MAKE_INVALID, addr);
    l1_wait(req);
  endtask

  // Raw transactions, sent exactly as built, for NoSnoop, maintenance and malformed
  // requests. The expected response (OKAY or SLVERR, beat count, RRESP bits, data) follows
  // from the specification's decoding and is checked; the results stay in the txn.
  function automatic fl2_tb_txn ace_read_txn(addr_t addr, logic [3:0] snoop,
                                             logic [1:0] domain, logic [7:0] len = 8'd3,
                                             logic [2:0] size = 3'd4,
                                             logic [1:0] burst = BURST_INCR,
                                             logic [1:0] bar = 2'b00);
    fl2_tb_txn txn;
    txn = new;
    txn.write = 1'b0;
    txn.addr = addr;
    txn.snoop = snoop;
    txn.domain = domain;
    txn.len = len;
    txn.size = size;
    txn.burst = burst;
    txn.bar = bar;
    return txn;
  endfunction

  function automatic fl2_tb_txn ace_write_txn(addr_t addr, logic [2:0] snoop,
                                              logic [1:0] domain, logic [7:0] len,
                                              logic [2:0] size, logic [1:0] burst,
                                              line_data_t data, line_strb_t strb,
                                              logic [1:0] bar = 2'b00);
    fl2_tb_txn txn;
    txn = new;
    txn.write = 1'b1;
    txn.addr = addr;
    txn.snoop = 4'(snoop);
    txn.domain = domain;
    txn.len = len;
    txn.size = size;
    txn.burst = burst;
    txn.bar = bar;
    txn.wline = data;
    txn.wstrb_line = strb;
    return txn;
  endfunction

  // Sends txn from core, with ID id if it is not negative, and waits for its response
  function automatic fl2_tb_req ace_raw_start(int core, fl2_tb_txn txn, int id = -1);
    fl2_tb_req req;
    req = l1_request(core, REQ_RAW, txn.addr);
    req.raw = txn;
    if (id >= 0) begin
      txn.id = ace_id_t'(id);
      txn.id_given = 1'b1;
    end
    return req;
  endfunction

  task automatic ace_raw(input int core, input fl2_tb_txn txn, input int id = -1);
    fl2_tb_req req;
    req = ace_raw_start(core, txn, id);
    l1_wait(req);
  endtask

  // Knobs of one core, or of every core with core = -1
  function automatic void set_snoop_delay(int core, int unsigned minimum, int unsigned maximum);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core >= 0 && c != core) continue;
      l1[c].snoop_delay_min = minimum;
      l1[c].snoop_delay_max = maximum;
    end
  endfunction

  // Percent of snoops decided before their CR is due, so the L1 acts on the new state
  // (an Evict, a store) before the block has the answer
  function automatic void set_early_decisions(int core, int unsigned pct);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core >= 0 && c != core) continue;
      l1[c].early_decide_pct = pct;
    end
  endfunction

  // Percent of cycles with RREADY, BREADY and ACREADY high
  function automatic void set_ready_pct(int core, int unsigned r_pct, int unsigned b_pct,
                                        int unsigned ac_pct);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core >= 0 && c != core) continue;
      l1[c].rready_pct = r_pct;
      l1[c].bready_pct = b_pct;
      l1[c].acready_pct = ac_pct;
    end
  endfunction

  // Percent of R beats taken only after RREADY was held low for 1 to maximum cycles
  function automatic void set_r_stalls(int core, int unsigned pct, int unsigned maximum);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core >= 0 && c != core) continue;
      l1[c].rstall_pct = pct;
      l1[c].rstall_max = maximum;
    end
  endfunction

  // Percent of cycles in which a ready AR, AW, W, CR or CD is held back
  function automatic void set_valid_gaps(int core, int unsigned ar_pct, int unsigned aw_pct,
                                         int unsigned w_pct, int unsigned cr_pct,
                                         int unsigned cd_pct);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core >= 0 && c != core) continue;
      l1[c].ar_gap_pct = ar_pct;
      l1[c].aw_gap_pct = aw_pct;
      l1[c].w_gap_pct = w_pct;
      l1[c].cr_gap_pct = cr_pct;
      l1[c].cd_gap_pct = cd_pct;
    end
  endfunction

  // RACK and WACK follow their R last beat or B after 1 to 1 + maximum cycles
  function automatic void set_ack_delay(int core, int unsigned maximum);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core >= 0 && c != core) continue;
      l1[c].ack_delay_max = maximum;
    end
  endfunction

  // IDs are drawn from these ranges; a range of one value makes same-ID chains
  function automatic void set_ids(int core, int unsigned read_min, int unsigned read_max,
                                  int unsigned write_min, int unsigned write_max);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core >= 0 && c != core) continue;
      l1[c].read_id_min = read_min;
      l1[c].read_id_max = read_max;
      l1[c].write_id_min = write_min;
      l1[c].write_id_max = write_max;
    end
  endfunction

  // Percent of coherent reads sent as WRAP bursts, and the cap on transactions in flight
  function automatic void set_shapes(int core, int unsigned wrap_pct, int unsigned outstanding);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core >= 0 && c != core) continue;
      l1[c].wrap_pct = wrap_pct;
      l1[c].max_outstanding = outstanding;
    end
  endfunction

  // Accept SLVERR on legal requests (memory error injection, failed sets)
  function automatic void set_allow_errors(bit allow);
    for (int c = 0; c < NUM_CORES; c++) l1[c].allow_errors = allow;
  endfunction

  // Backpressure presets on every L1 channel and on the memory: 0 none, 1 light, 2 heavy
  function automatic void set_backpressure(int unsigned level);
    case (level)
      0: begin
        set_ready_pct(-1, 100, 100, 100);
        set_valid_gaps(-1, 0, 0, 0, 0, 0);
        set_snoop_delay(-1, 0, 2);
        set_ack_delay(-1, 0);
        u_mem.set_backpressure(0, 0, 0, 0, 0);
      end
      1: begin
        set_ready_pct(-1, 85, 85, 85);
        set_valid_gaps(-1, 10, 10, 10, 10, 10);
        set_snoop_delay(-1, 0, 8);
        set_ack_delay(-1, 2);
        u_mem.set_backpressure(25, 25, 25, 20, 20);
      end
      default: begin
        set_ready_pct(-1, 55, 55, 55);
        set_valid_gaps(-1, 35, 35, 35, 35, 35);
        set_snoop_delay(-1, 0, 20);
        set_ack_delay(-1, 8);
        u_mem.set_backpressure(50, 50, 50, 45, 45);
      end
    endcase
  endfunction

  // Time
  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic bit system_idle();
    for (int c = 0; c < NUM_CORES; c++) if (!l1[c].idle()) return 1'b0;
    return u_mem.outstanding() == 0;
  endfunction

  // Waits until the tags are initialised and every L1 and the memory have had nothing in
  // flight for 8 cycles; a hang is caught by the watchdog
  task automatic wait_quiet();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (system_idle() && !in_reset && cycles_since_reset > SETS_PER_BANK + 4) quiet++;
      else quiet = 0;
    end
  endtask

  // Reset of the block, the L1s and the memory's transactions, usable in mid-traffic.
  // Everything in flight is dropped and the shadow memory reloads from memory.
  task automatic apply_reset(int unsigned cycles);
    @(posedge clk);
    reset_from_now(cycles);
  endtask

  // The same from the current time step, so that a test that has just seen a handshake
  // at this edge gets rst_n sampled low at the next one
  task automatic reset_from_now(int unsigned cycles);
    line_addr_t line;
    rst_n <= 1'b0;
    in_reset = 1'b1;
    repeat (cycles + 1) @(posedge clk);
    rst_n <= 1'b1;
    // With one low edge the L1 clocking block may run after this step and find in_reset
    // already clear, so the L1s are reset here as well
    for (int c = 0; c < NUM_CORES; c++) l1[c].reset();
    foreach (shadow.value[line]) shadow.reload(line, u_mem.read_line(line));
    in_reset = 1'b0;
  endtask

  // Memory compare after every line has left the L1s and the L2
  task automatic flush_and_compare();
    fl2_tb_req reqs[$];
    line_addr_t line;
    line_data_t memory;
    line_data_t cmask;
    tag_entry_t entry;
    int way;
    int unsigned mismatches;
    int unsigned core;

    wait_quiet();
    if (inclusion_check) check_l2_contents("before the flush");
    for (int c = 0; c < NUM_CORES; c++) begin
      foreach (l1[c].state[line]) begin
        if (l1[c].state[line] != L1_I) reqs.push_back(l1_request(c, REQ_EVICT, line_base(line)));
      end
    end
    foreach (reqs[i]) l1_wait(reqs[i]);
    reqs.delete();
    wait_quiet();
    if (inclusion_check) check_l2_contents("after the L1 write-backs");

    core = 0;
    foreach (shadow.value[line]) begin
      reqs.push_back(l1_request(int'(core), REQ_CLEAN_INVALID, line_base(line)));
      core = (core + 1) % NUM_CORES;
    end
    foreach (reqs[i]) l1_wait(reqs[i]);
    wait_quiet();

    mismatches = 0;
    foreach (shadow.value[line]) begin
      if (u_mem.line_lost(line)) continue;
      memory = u_mem.read_line(line);
      cmask = strb_to_mask(shadow.defined[line]);
      if ((memory & cmask) != (shadow.value[line] & cmask)) begin
        mismatches++;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (shadow.defined[line][b] && memory[8*b+:8] != shadow.value[line][8*b+:8]) begin
            tb_error($sformatf("final memory of line %08h byte %0d is %02h, shadow has %02h",
                               line_base(line), b, memory[8*b+:8],
                               shadow.value[line][8*b+:8]));
            break;
          end
        end
      end
      if (inclusion_check && l2_lookup(line_base(line), entry, way)) begin
        tb_error($sformatf("line %08h still valid in L2 way %0d after CleanInvalid",
                           line_base(line), way));
      end
    end
    $display("final compare: %0d lines, %0d differ, %0d ambiguous NoSnoop writes",
             shadow.value.num(), mismatches, shadow.ambiguous_count);
  endtask

  // Result line and end of simulation
  function automatic void finish_test(string reason);
    int unsigned errors;
    test_finished = 1'b1;
    errors = error_count();
    u_mem.report();
    $display("shadow: %0d beats checked, %0d memory checks after cleans", shadow.checked_beats,
             shadow.memory_checks);
    foreach (shadow.events[name]) $display("  %8d  %s", shadow.events[name], name);
    if (reason != "") $display("stopped: %s", reason);
    $display("RESULT test=%s build=%s seed=%0d cycles=%0d transactions=%0d errors=%0d %s",
             current_test, BUILD_NAME, test_seed, tb_cycle, transaction_count(), errors,
             (errors == 0 && reason == "") ? "PASS" : "FAIL");
    $finish;
  endfunction
