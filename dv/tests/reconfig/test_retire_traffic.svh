// Retirement of one dirty way under use case 1 traffic: time to done, and the traffic's
// bandwidth against a run of the same seed without the retirement

  localparam int unsigned RETIRE_WAY = 5;
  localparam int unsigned RETIRE_AFTER = 600;
  localparam int unsigned TRAFFIC_LINES = 96;

  // Every line of the way to retire is dirty, half in the L2 and half in an L1, so the
  // walk has the most to write
  task automatic retire_prepare();
    way_mask_t masks[NUM_CORES];
    fl2_tb_req reqs[$];
    addr_t addr;
    int core;

    apply_reset(4);
    wait_cycles(SETS_PER_BANK + 8);
    alloc_masks_reset();
    u_mem.set_seeds(test_seed, test_seed + 32'h1000);
    u_apb.set_seed(test_seed);
    set_backpressure(1);
    foreach (masks[c]) masks[c] = way_bit(RETIRE_WAY);
    commit_now(masks);
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int s = 0; s < SETS_PER_BANK; s++) begin
        addr = make_addr(b, s, 32'h2_0000 + s);
        core = (b + s) % NUM_CORES;
        reqs.push_back(l1_request(core, REQ_STORE, addr, random_line(), '1));
        if (s % 2 == 0) reqs.push_back(l1_request(core, REQ_EVICT, addr));
      end
    end
    directed_wait_all(reqs, 50000, "filling the way to retire");
    commit_every_way();
    wait_quiet();
    tb_check(lines_in_way(RETIRE_WAY, 1'b0) == NUM_BANKS * SETS_PER_BANK, $sformatf(
             "way %0d holds %0d lines before the retirement, %0d expected", RETIRE_WAY,
             lines_in_way(RETIRE_WAY, 1'b0), NUM_BANKS * SETS_PER_BANK));
  endtask

  longint unsigned limit_beats;
  longint unsigned limit_w_beats;
  longint unsigned limit_requests;

  function automatic void retire_traffic_pool();
    traffic_pool.delete();
    for (int i = 0; i < TRAFFIC_LINES; i++) begin
      traffic_pool.push_back(make_addr(i % NUM_BANKS, (7 * i) % SETS_PER_BANK, 32'h3_0000 + i));
    end
  endfunction

  task automatic test_retire_traffic();
    longint unsigned cycles;
    longint unsigned window;
    longint unsigned start;
    longint unsigned offset;
    longint unsigned beats[2];
    longint unsigned w_beats[2];
    longint unsigned requests[2];
    logic [31:0] status;
    int unsigned loss_tenths;

    reconfig_setup();
    retire_traffic_pool();

    // With the retirement first, so the window to compare is known
    retire_prepare();
    traffic_start(test_seed);
    wait_cycles(RETIRE_AFTER);
    ace_beats = 0;
    mem_w_beats = 0;
    start = tb_cycle;
    traffic_requests = 0;
    retire_start(RETIRE_WAY);
    fork
      begin
        while (tb_cycle < retire_write + RETIRE_LIMIT) @(posedge clk);
        limit_beats = ace_beats;
        limit_w_beats = mem_w_beats;
        limit_requests = traffic_requests;
      end
    join_none
    retire_finish(RETIRE_LIMIT, 1'b0, status, cycles);
    offset = retire_write - start;
    if (cycles <= RETIRE_LIMIT) begin
      window = cycles;
      beats[1] = ace_beats;
      w_beats[1] = mem_w_beats;
      requests[1] = traffic_requests;
    end else begin
      window = RETIRE_LIMIT;
      beats[1] = limit_beats;
      w_beats[1] = limit_w_beats;
      requests[1] = limit_requests;
    end
    traffic_end();
    wait_quiet();
    $display("retire: way %0d of %0d lines, all dirty, done %0d cycles after the APB write (limit %0d)",
             RETIRE_WAY, NUM_BANKS * SETS_PER_BANK, cycles, RETIRE_LIMIT);
    tb_check(cycles <= RETIRE_LIMIT, $sformatf("retirement took %0d cycles, limit %0d", cycles,
                                               RETIRE_LIMIT));

    // The same seed without the retirement, measured over the same cycles
    retire_prepare();
    traffic_start(test_seed);
    wait_cycles(RETIRE_AFTER);
    ace_beats = 0;
    mem_w_beats = 0;
    traffic_requests = 0;
    start = tb_cycle;
    while (tb_cycle < start + offset + window) @(posedge clk);
    beats[0] = ace_beats;
    w_beats[0] = mem_w_beats;
    requests[0] = traffic_requests;
    traffic_end();

    $display("retire workload: use case 1 mix (loads, stores, upgrades, write-backs, cleans and drops weighted 30, 30, 10, 12, 6 and 8) from %0d cores, %0d in flight each, on %0d shared lines, light backpressure, memory latency 20 to 60",
             NUM_CORES, traffic_in_flight, TRAFFIC_LINES);
    for (int run = 0; run < 2; run++) begin
      $display("retire %s: %0d cycles, %0d requests, %0d ACE data beats (%0d.%02d per cycle), AXI W %0d beats (%0d%% of cycles)",
               run ? "run" : "baseline", offset + window, requests[run], beats[run],
               beats[run] / (offset + window), (100 * beats[run] / (offset + window)) % 100,
               w_beats[run], 100 * w_beats[run] / (offset + window));
    end
    loss_tenths = (beats[1] >= beats[0]) ? 0 : int'(1000 * (beats[0] - beats[1]) / beats[0]);
    $display("retire: bandwidth loss %0d.%0d%% (limit %0d%%)", loss_tenths / 10, loss_tenths % 10,
             RETIRE_LOSS_PERCENT);
    tb_check(beats[0] > 0, "the baseline run moved no data");
    tb_check(loss_tenths <= 10 * RETIRE_LOSS_PERCENT, $sformatf(
             "traffic lost %0d.%0d%% of its bandwidth during the retirement, limit %0d%%",
             loss_tenths / 10, loss_tenths % 10, RETIRE_LOSS_PERCENT));
  endtask
