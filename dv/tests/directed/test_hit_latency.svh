// Unloaded read hit latency, AR handshake to first R beat

  task automatic test_hit_latency();
    addr_t lines[$];
    line_data_t data;
    int unsigned worst;
    int unsigned best;
    int unsigned samples;
    int core;
    longint unsigned reads_before;

    @(posedge clk);
    set_backpressure(0);
    set_ack_delay(-1, 0);
    wait_cycles(INIT_LIMIT + 2);

    // Resident lines with no owner, in every bank
    for (int i = 0; i < 4 * NUM_BANKS; i++) lines.push_back(set_line(i, 10 + i, 32'hE000 + i));
    foreach (lines[i]) begin
      l1_load(i % NUM_CORES, lines[i], data);
      l1_drop(i % NUM_CORES, lines[i]);
    end
    wait_quiet();

    worst = 0;
    best = '1;
    samples = 0;
    foreach (lines[i]) begin
      for (int kind = 0; kind < 2; kind++) begin
        core = (i + kind) % NUM_CORES;
        wait_quiet();
        latency_values.delete();
        latency_addrs.delete();
        latency_cores.delete();
        monitor_latency = 1'b1;
        reads_before = u_mem.read_count;
        if (kind == 0) begin
          l1_load(core, lines[i], data);
        end else begin
          l1_read_nosnoop(core, lines[i], 8'd3, 3'd4, BURST_INCR, data);
        end
        monitor_latency = 1'b0;
        l1_drop(core, lines[i]);
        if (u_mem.read_count != reads_before) begin
          tb_error($sformatf("read of %08h missed, a resident line was expected", lines[i]));
          continue;
        end
        if (latency_values.size() != 1) begin
          tb_error($sformatf("%0d reads measured for one %s of %08h", latency_values.size(),
                             kind == 0 ? "ReadShared" : "ReadNoSnoop", lines[i]));
          continue;
        end
        samples++;
        if (latency_values[0] > worst) worst = latency_values[0];
        if (latency_values[0] < best) best = latency_values[0];
        if (latency_values[0] > HIT_LATENCY_LIMIT) begin
          tb_error($sformatf("%s hit of %08h from core %0d: first beat %0d cycles after AR, limit %0d",
                             kind == 0 ? "ReadShared" : "ReadNoSnoop", lines[i], core,
                             latency_values[0], HIT_LATENCY_LIMIT));
        end
      end
    end
    tb_check(samples == 2 * lines.size(), $sformatf("only %0d of %0d hits measured", samples,
                                                    2 * lines.size()));
    $display("hit latency: worst %0d cycles, best %0d cycles over %0d unloaded hits; limit %0d, design %0d",
             worst, best, samples, HIT_LATENCY_LIMIT, HIT_LATENCY_DESIGN);
  endtask
