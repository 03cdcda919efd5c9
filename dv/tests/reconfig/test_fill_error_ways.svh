// Every allowed way of a set is reserved by a fill that fails, while a further miss waits
// for a way

  task automatic test_fill_error_ways();
    way_mask_t masks[NUM_CORES];
    fl2_tb_req failing[$];
    fl2_tb_req waiting[$];
    fl2_tb_req reqs[$];
    addr_t bad[2];
    addr_t good[2];
    int unsigned ways[2];
    int waiter_core;
    longint unsigned start;
    longint unsigned first_error;
    bit all_in_flight;
    int way;

    reconfig_setup();
    set_backpressure(0);
    set_allow_errors(1'b1);
    waiter_core = (NUM_CORES > 2) ? 2 : 0;
    for (int i = 0; i < 8; i++) begin
      ways[0] = (2 * i) % NUM_WAYS;
      ways[1] = (2 * i + 3) % NUM_WAYS;
      foreach (masks[c]) masks[c] = '1;
      masks[1] = way_bit(ways[0]) | way_bit(ways[1]);
      masks[waiter_core] = masks[1];
      commit_now(masks);
      for (int k = 0; k < 2; k++) begin
        bad[k] = set_line(i, 44 + i, 32'hB000 + 16 * k + i);
        good[k] = set_line(i, 44 + i, 32'hB100 + 16 * k + i);
        u_mem.add_read_error_line(addr_line(bad[k]));
      end

      // Two slow fills that will fail hold both ways core 1 may use
      u_mem.set_latency(300, 300);
      failing.delete();
      for (int k = 0; k < 2; k++) failing.push_back(l1_request(1, REQ_LOAD, bad[k]));
      start = tb_cycle;
      do begin
        @(posedge clk);
        all_in_flight = u_mem.read_in_flight(addr_line(bad[0])) &&
            u_mem.read_in_flight(addr_line(bad[1]));
      end while (!all_in_flight && tb_cycle - start < 200);
      tb_check(all_in_flight, "the two failing fills are not both in flight");

      // Misses of core 1 and of another core with the same mask find no free way
      waiting.delete();
      waiting.push_back(l1_request(1, REQ_LOAD, good[0]));
      waiting.push_back(l1_request(waiter_core, REQ_STORE, good[1], random_line(), '1));
      wait_cycles(40);
      if (u_mem.read_in_flight(addr_line(bad[0])) && u_mem.read_in_flight(addr_line(bad[1])) &&
          waiting[0].accepted && memory_reads_of(addr_line(good[0])) == 0 &&
          memory_reads_of(addr_line(good[1])) == 0 && !waiting[0].done && !waiting[1].done) begin
        scenario_hit("misses wait while every allowed way has a failing fill");
      end
      u_mem.set_latency(20, 60);

      directed_wait_all(failing, 3000, "failing fills");
      foreach (failing[k]) begin
        tb_check(failing[k].error, $sformatf("read of %08h did not fail", bad[k]));
        tb_check(l2_way(bad[k]) < 0, $sformatf("%08h allocated after its fill failed", bad[k]));
      end
      foreach (waiting[k]) begin
        directed_wait(waiting[k], 3000, $sformatf("miss of %08h waiting for a way", good[k]));
        tb_check(!waiting[k].error, $sformatf("miss of %08h answered SLVERR", good[k]));
        way = l2_way(good[k]);
        tb_check(way == int'(ways[0]) || way == int'(ways[1]), $sformatf(
                 "%08h in way %0d, allowed ways %0d and %0d", good[k], way, ways[0], ways[1]));
      end
      first_error = fill_return(addr_line(bad[0]));
      if (fill_return(addr_line(bad[1])) < first_error) first_error = fill_return(addr_line(bad[1]));
      for (int k = 0; k < 2; k++) begin
        tb_check(last_mem_read(addr_line(good[k]), tb_cycle) >= first_error, $sformatf(
                 "fill of %08h went out before a way was released", good[k]));
      end
      u_mem.clear_error_lines();

      reqs.delete();
      for (int c = 0; c < NUM_CORES; c++) reqs.push_back(l1_request(c, REQ_LOAD, bad[c % 2]));
      directed_wait_all(reqs, 5000, "reads after the failed fills");
      foreach (reqs[k]) tb_check(!reqs[k].error, "read after the failed fills answered SLVERR");
    end
    set_allow_errors(1'b0);
    commit_every_way();
    scenario_require("misses wait while every allowed way has a failing fill", 6);
  endtask
