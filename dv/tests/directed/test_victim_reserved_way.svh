// Victim choice in a set where another transaction holds a line, with restricted masks

  task automatic test_victim_reserved_way();
    fl2_tb_req read_a;
    fl2_tb_req read_b;
    fl2_tb_req read_c;
    fl2_tb_req reqs[$];
    addr_t line_a;
    addr_t line_b;
    addr_t line_c;
    addr_t line_d;
    way_mask_t masks[NUM_CORES];
    int unsigned way;
    int miss_core;
    longint unsigned start;
    bit counted;
    tag_entry_t entry;
    int found_way;

    @(posedge clk);
    set_backpressure(0);
    set_snoop_delay(-1, 0, 4);
    miss_core = (NUM_CORES > 2) ? 2 : 1;

    for (int i = 0; i < 16; i++) begin
      way = i % (NUM_WAYS - 1);
      line_a = set_line(i, 56 + i / NUM_BANKS, 32'h8000 + i);
      line_b = set_line(i, 56 + i / NUM_BANKS, 32'h8100 + i);
      line_c = set_line(i, 56 + i / NUM_BANKS, 32'h8200 + i);
      line_d = set_line(i, 56 + i / NUM_BANKS, 32'h8300 + i);

      // Core 1 owns A dirty in way w. Core 0 may use ways w and w+1, the third core only w.
      foreach (masks[c]) masks[c] = way_bit(way);
      masks[0] = way_bit(way) | way_bit(way + 1);
      commit_masks(masks);
      l1_store(1, line_a, random_line(), '1);
      tb_check(l2_lookup(line_a, entry, found_way) && found_way == int'(way), $sformatf(
               "setup: %08h in way %0d, way %0d expected", line_a, found_way, way));

      // D fills way w+1 and is the most recently used, so only the rule that leaves held
      // ways out keeps a victim choice away from way w
      directed_load(0, line_d);
      tb_check(l2_lookup(line_d, entry, found_way) && found_way == int'(way) + 1, $sformatf(
               "setup: %08h in way %0d, way %0d expected", line_d, found_way, way + 1));

      // Core 0 reads A, which snoops the slow owner and holds way w meanwhile
      set_snoop_delay(1, 60, 80);
      read_a = l1_request(0, REQ_LOAD, line_a);
      start = tb_cycle;
      while (!l1[1].snoop_outstanding(addr_line(line_a))) begin
        if (tb_cycle - start > 1000) begin
          tb_error($sformatf("no snoop of %08h reached its owner", line_a));
          break;
        end
        @(posedge clk);
      end

      // Misses in the same set: B may only take w+1, C must wait for A's transaction
      read_b = l1_request(0, REQ_LOAD, line_b);
      read_c = l1_request(miss_core, REQ_LOAD, line_c);
      counted = 1'b0;
      start = tb_cycle;
      while (!(read_a.done && read_b.done && read_c.done)) begin
        if (!counted && read_b.accepted && l1[1].snoop_outstanding(addr_line(line_a))) begin
          scenario_hit("miss while a hit snoops in its set");
          counted = 1'b1;
        end
        if (tb_cycle - start > 5000) begin
          tb_error($sformatf("reads in set of %08h not done after 5000 cycles", line_a));
          dump_outstanding();
          finish_test("request did not complete");
        end
        @(posedge clk);
      end
      set_snoop_delay(1, 0, 4);
      wait_quiet();

      if (l2_lookup(line_b, entry, found_way)) begin
        tb_check(found_way == int'(way) + 1, $sformatf(
                 "%08h allocated in way %0d while way %0d was held, way %0d expected", line_b,
                 found_way, way, way + 1));
      end else begin
        tb_error($sformatf("%08h not valid in the L2 after its read", line_b));
      end
      if (l2_lookup(line_c, entry, found_way)) begin
        tb_check(found_way == int'(way), $sformatf(
                 "%08h allocated in way %0d, its only allowed way is %0d", line_c, found_way,
                 way));
      end else begin
        tb_error($sformatf("%08h not valid in the L2 after its read", line_c));
      end
      tb_check(!l2_lookup(line_a, entry, found_way), $sformatf(
               "%08h still valid in way %0d after its way was reused", line_a, found_way));
      for (int c = 0; c < NUM_CORES; c++) begin
        tb_check(l1_state(c, line_a) == L1_I, $sformatf(
                 "core %0d holds evicted %08h in %s", c, line_a, state_name(l1_state(c, line_a))));
      end

      reqs.delete();
      reqs.push_back(l1_request(NUM_CORES - 1, REQ_LOAD, line_a));
      directed_wait_all(reqs, 5000, "read of the evicted line");
    end
    commit_all_ways();
    scenario_require("miss while a hit snoops in its set", 8);
  endtask
