// A commit lands after a miss has chosen a victim in a way the new mask forbids

  task automatic test_commit_forbidden_victim();
    way_mask_t masks[NUM_CORES];
    fl2_tb_req fill;
    fl2_tb_req reqs[$];
    addr_t line_a;
    addr_t line_b;
    addr_t line_c;
    addr_t line_d;
    int unsigned old_way;
    int unsigned new_way;
    logic [31:0] status;
    longint unsigned start;
    longint unsigned landed;
    bit busy_seen;

    reconfig_setup();
    set_backpressure(0);
    for (int i = 0; i < 8; i++) begin
      old_way = (3 * i + 1) % NUM_WAYS;
      new_way = (old_way + 1 + i % (NUM_WAYS - 1)) % NUM_WAYS;
      line_a = set_line(i, 20 + i, 32'hA000 + i);
      line_b = set_line(i, 20 + i, 32'hA100 + i);
      line_c = set_line(i, 20 + i, 32'hA200 + i);
      line_d = set_line(i, 20 + i, 32'hA300 + i);

      // Core 1 may only use the old way, and A sits there
      foreach (masks[c]) masks[c] = '1;
      masks[1] = way_bit(old_way);
      commit_now(masks);
      directed_load(1, line_a);
      tb_check(l2_way(line_a) == int'(old_way), $sformatf("setup: %08h in way %0d, way %0d expected",
                                                          line_a, l2_way(line_a), old_way));

      // B misses with A as its victim, and its fill is held in memory
      u_mem.set_latency(400, 400);
      fill = l1_request(1, REQ_LOAD, line_b);
      start = tb_cycle;
      while (!u_mem.read_in_flight(addr_line(line_b)) && tb_cycle - start < 200) @(posedge clk);
      tb_check(u_mem.read_in_flight(addr_line(line_b)), $sformatf("no memory read of %08h",
                                                                  line_b));
      u_mem.set_latency(20, 60);

      // The commit forbids the way B reserved. It stays busy until that fill lands.
      masks[1] = way_bit(new_way);
      commit_start(masks);
      busy_seen = 1'b0;
      do begin
        reg_read(OFFSET_COMMIT_STATUS, status);
        if (u_mem.read_in_flight(addr_line(line_b))) begin
          tb_check(status[PROGRESS_DONE] == 1'b0, $sformatf(
                   "commit done while the fill of %08h into a forbidden way is outstanding", line_b));
          if (status[PROGRESS_BUSY]) busy_seen = 1'b1;
        end
      end while (status[PROGRESS_DONE] == 1'b0 && status[PROGRESS_REJECTED] == 1'b0 &&
                 tb_cycle - start < 3000);
      if (busy_seen) scenario_hit("commit busy while a forbidden way is reserved");
      landed = fill_return(addr_line(line_b));
      tb_check(landed != 0 && landed < tb_cycle, $sformatf(
               "commit ended before the fill of %08h returned", line_b));
      commit_finish(masks, 1'b0, 2000, status);
      directed_wait(fill, 2000, "the held fill");

      // B stays where it was reserved, and later misses use the new way only
      tb_check(l2_way(line_b) == int'(old_way), $sformatf(
               "%08h in way %0d, its reserved way was %0d", line_b, l2_way(line_b), old_way));
      tb_check(l2_way(line_a) < 0, $sformatf("victim %08h still valid", line_a));
      directed_load(1, line_c);
      tb_check(l2_way(line_c) == int'(new_way), $sformatf(
               "%08h in way %0d after the commit, way %0d expected", line_c, l2_way(line_c),
               new_way));
      directed_load(1, line_d);
      tb_check(l2_way(line_d) == int'(new_way) && l2_way(line_c) < 0, $sformatf(
               "%08h in way %0d, %08h in way %0d: D must replace C in way %0d", line_d,
               l2_way(line_d), line_c, l2_way(line_c), new_way));
      tb_check(l2_way(line_b) == int'(old_way), $sformatf(
               "%08h left way %0d, which core 1 may no longer allocate", line_b, old_way));

      reqs.delete();
      for (int c = 0; c < NUM_CORES; c++) begin
        reqs.push_back(l1_request(c, REQ_LOAD, line_a));
        reqs.push_back(l1_request(c, REQ_LOAD, line_b));
      end
      directed_wait_all(reqs, 5000, "reads after the commit");
    end
    commit_every_way();
    scenario_require("commit busy while a forbidden way is reserved", 6);
  endtask
