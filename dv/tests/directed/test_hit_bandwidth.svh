// Aggregate read bandwidth of four cores streaming ReadShared hits to random lines

  localparam int unsigned BANDWIDTH_LINES = 1024;
  localparam int unsigned BANDWIDTH_WINDOW = 4000;
  localparam int unsigned BANDWIDTH_WARMUP = 400;
  bit bandwidth_running = 1'b0;

  function automatic addr_t bandwidth_line(int unsigned index);
    return addr_t'(32'h0080_0000) + addr_t'(index * LINE_BYTES);
  endfunction

  // Keeps far more loads queued than the port has read slots; a finished load is followed
  // by a silent drop so the next load of the line goes to the block again
  task automatic bandwidth_core(int core);
    fl2_tb_req live[$];
    addr_t addr;
    while (bandwidth_running) begin
      for (int k = live.size() - 1; k >= 0; k--) begin
        if (live[k].done) begin
          if (live[k].error || live[k].aborted) tb_error($sformatf("core %0d: hit read failed", core));
          void'(l1_request(core, REQ_DROP, live[k].addr));
          live.delete(k);
        end
      end
      while (live.size() < 24) begin
        addr = bandwidth_line(random_range(0, BANDWIDTH_LINES - 1));
        live.push_back(l1_request(core, REQ_LOAD, addr));
      end
      @(posedge clk);
    end
    while (live.size() > 0) begin
      for (int k = live.size() - 1; k >= 0; k--) if (live[k].done) live.delete(k);
      @(posedge clk);
    end
  endtask

  task automatic test_hit_bandwidth();
    fl2_tb_req reqs[$];
    longint unsigned reads_before;
    real beats_per_cycle;
    real percent;

    @(posedge clk);
    set_backpressure(0);
    set_ack_delay(-1, 0);
    set_snoop_delay(-1, 0, 2);
    set_shapes(-1, 0, 16);

    // Every line resident with no owner and no L1 copy
    for (int unsigned i = 0; i < BANDWIDTH_LINES; i++) begin
      reqs.push_back(l1_request(int'(i % NUM_CORES), REQ_LOAD, bandwidth_line(i)));
      if (reqs.size() >= 64) begin
        directed_wait(reqs[0], 20000, "preload");
        void'(reqs.pop_front());
      end
    end
    directed_wait_all(reqs, 20000, "preload");
    reqs.delete();
    for (int unsigned i = 0; i < BANDWIDTH_LINES; i++) begin
      reqs.push_back(l1_request(int'(i % NUM_CORES), REQ_DROP, bandwidth_line(i)));
    end
    directed_wait_all(reqs, 1000, "drops");
    wait_quiet();

    reads_before = u_mem.read_count;
    bandwidth_running = 1'b1;
    for (int c = 0; c < NUM_CORES; c++) begin
      fork
        automatic int core = c;
        bandwidth_core(core);
      join_none
    end
    wait_cycles(BANDWIDTH_WARMUP);
    monitor_window_cycles = 0;
    monitor_window_beats = 0;
    monitor_beats = 1'b1;
    wait_cycles(BANDWIDTH_WINDOW);
    monitor_beats = 1'b0;
    bandwidth_running = 1'b0;
    wait_quiet();

    beats_per_cycle = real'(monitor_window_beats) / real'(monitor_window_cycles);
    percent = 100.0 * beats_per_cycle / real'(NUM_CORES);
    $display("hit bandwidth: %0d R beats in %0d cycles on %0d ports, %0.3f beats per cycle, %0.1f%% of the ports; limit %0d%%",
             monitor_window_beats, monitor_window_cycles, NUM_CORES, beats_per_cycle, percent,
             HIT_BANDWIDTH_PERCENT);
    tb_check(monitor_window_cycles >= BANDWIDTH_WINDOW, $sformatf(
             "measurement window of %0d cycles, at least %0d needed", monitor_window_cycles,
             BANDWIDTH_WINDOW));
    tb_check(u_mem.read_count == reads_before, $sformatf(
             "%0d memory reads while streaming hits to resident lines",
             u_mem.read_count - reads_before));
    tb_check(percent >= real'(HIT_BANDWIDTH_PERCENT), $sformatf(
             "hit bandwidth %0.1f%% of %0d beats per cycle, limit %0d%%", percent, NUM_CORES,
             HIT_BANDWIDTH_PERCENT));
  endtask
