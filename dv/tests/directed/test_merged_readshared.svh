// ReadShared misses of several cores to one line, merged onto one fill, then a writer

  task automatic test_merged_readshared();
    fl2_tb_req reqs[$];
    addr_t line_x;
    longint unsigned reads_before;
    longint unsigned start;
    int in_flight;
    bit counted;
    bit all_done;
    int writer;
    fl2_tb_txn txn;

    @(posedge clk);
    set_backpressure(0);
    set_snoop_delay(-1, 0, 4);
    u_mem.set_latency(40, 60);

    for (int i = 0; i < 24; i++) begin
      line_x = set_line(i, 48 + i / NUM_BANKS, 32'h7000 + i);
      reads_before = u_mem.read_count;
      reqs.delete();
      for (int c = 0; c < NUM_CORES; c++) begin
        reqs.push_back(l1_request(c, REQ_LOAD, line_x));
        if (i % 2 == 1) repeat (random_range(0, 3)) @(posedge clk);
      end

      start = tb_cycle;
      counted = 1'b0;
      do begin
        all_done = 1'b1;
        foreach (reqs[k]) if (!reqs[k].done) all_done = 1'b0;
        in_flight = 0;
        for (int c = 0; c < NUM_CORES; c++) begin
          if (l1[c].busy.exists(addr_line(line_x))) begin
            txn = l1[c].busy[addr_line(line_x)];
            if (txn.kind == TX_READ_SHARED && txn.accepted && txn.beats == 0) in_flight++;
          end
        end
        if (!counted && in_flight >= 2) begin
          scenario_hit("ReadShared misses of one line in flight together");
          counted = 1'b1;
        end
        if (tb_cycle - start > 5000) begin
          tb_error($sformatf("ReadShared misses of %08h not done after 5000 cycles", line_x));
          dump_outstanding();
          finish_test("request did not complete");
        end
        if (!all_done) @(posedge clk);
      end while (!all_done);
      if (u_mem.read_count - reads_before == 1 && counted) scenario_hit("merged onto one fill");

      // Every reader holds the line shared, never unique
      for (int c = 0; c < NUM_CORES; c++) begin
        tb_check(l1_state(c, line_x) == L1_SC, $sformatf(
                 "core %0d holds %08h in %s after a ReadShared, SC expected", c, line_x,
                 state_name(l1_state(c, line_x))));
      end

      // One of them writes, which must invalidate every other copy
      writer = i % NUM_CORES;
      l1_store_word(writer, line_x + 8 * (i % WORDS_PER_LINE), {$urandom, $urandom});
      for (int c = 0; c < NUM_CORES; c++) begin
        if (c == writer) continue;
        tb_check(l1_state(c, line_x) == L1_I, $sformatf(
                 "core %0d still holds %08h in %s after core %0d's store", c, line_x,
                 state_name(l1_state(c, line_x)), writer));
      end
      reqs.delete();
      for (int c = 0; c < NUM_CORES; c++) begin
        if (c != writer) reqs.push_back(l1_request(c, REQ_LOAD, line_x));
      end
      directed_wait_all(reqs, 5000, "reads after the store");
    end
    scenario_require("ReadShared misses of one line in flight together", 8);
    scenario_require("merged onto one fill", 1);
  endtask
