// A tag cell stuck at a wrong value, under traffic to its set and way from every core

  bit stuck_enable = 1'b0;
  addr_t stuck_line;
  int stuck_way;
  int unsigned stuck_bit;
  logic stuck_value;
  longint unsigned stuck_rewrites = 0;
  longint unsigned stuck_error_cycles = 0;
  addr_t stuck_pool[$];
  int unsigned stuck_active = 0;

  // The cell is forced between edges, so every RAM read sees it and every write of the row
  // is undone before the next edge, as a stuck cell would do
  always @(negedge clk) begin
    fl2_sram_backdoor_pkg::bd_row_t row;
    int unsigned index;
    if (stuck_enable) begin
      index = stuck_way * TAG_CODE_W + stuck_bit;
      row = ecc_read_tags(stuck_line);
      if (row[index] !== stuck_value) begin
        row[index] = stuck_value;
        fl2_sram_backdoor_pkg::bd_write_row(tag_ram_path(int'(addr_bank(stuck_line))),
                                            int'(addr_set(stuck_line)), row);
        stuck_rewrites++;
      end
      if (ecc_tag_syndrome(row[stuck_way*TAG_CODE_W+:TAG_CODE_W]) != '0) stuck_error_cycles++;
    end
  end

  task automatic stuck_traffic(int core, int unsigned count);
    fl2_tb_req live[$];
    addr_t addr;
    int unsigned draw;
    line_strb_t strb;
    for (int unsigned n = 0; n < count; n++) begin
      while (live.size() >= 4) begin
        @(posedge clk);
        for (int i = live.size() - 1; i >= 0; i--) begin
          if (live[i].done) begin
            if (live[i].error) tb_error($sformatf("core %0d: request to %08h answered SLVERR",
                                                  core, live[i].addr));
            live.delete(i);
          end
        end
      end
      addr = stuck_pool[random_range(0, stuck_pool.size() - 1)];
      draw = random_range(0, 99);
      if (draw < 35) live.push_back(l1_request(core, REQ_LOAD, addr));
      else if (draw < 65) begin
        strb = line_strb_t'(8'hFF) << (8 * random_range(0, WORDS_PER_LINE - 1));
        live.push_back(l1_request(core, REQ_STORE, addr, random_line(), strb));
      end else if (draw < 80) live.push_back(l1_request(core, REQ_EVICT, addr));
      else if (draw < 88) live.push_back(l1_request(core, REQ_CLEAN, addr));
      else if (draw < 93) live.push_back(l1_request(core, REQ_DROP, addr));
      else if (draw < 97) live.push_back(l1_request(core, REQ_READ_NOSNOOP, addr));
      else live.push_back(l1_request(core, REQ_WRITE_NOSNOOP, addr, random_line(), '1));
      repeat (random_range(0, 3)) @(posedge clk);
    end
    foreach (live[i]) begin
      directed_wait(live[i], 10000, $sformatf("core %0d request to %08h", core, live[i].addr));
      if (live[i].error) tb_error($sformatf("core %0d: request to %08h answered SLVERR", core,
                                            live[i].addr));
    end
    stuck_active--;
  endtask

  task automatic test_stuck_tag_bit();
    localparam int unsigned ROUNDS = 7;
    fl2_tb_req reqs[$];
    way_mask_t masks[NUM_CORES];
    addr_t fresh;
    ecc_field_e field;
    tag_entry_t entry;
    int found_way;
    int core;
    int unsigned bank;
    int unsigned set;
    longint unsigned rewrites_before;
    longint unsigned errors_before;
    fl2_sram_backdoor_pkg::bd_row_t row;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(1);
    age_limit = 5000;
    idle_limit = 3000;

    for (int round = 0; round < ROUNDS; round++) begin
      bank = round % NUM_BANKS;
      set = 40 + round;
      field = ecc_field_e'(round % ECC_FIELDS);
      stuck_pool.delete();
      for (int t = 0; t < NUM_WAYS + 4; t++) begin
        stuck_pool.push_back(set_line(bank, set, 32'hA000 + 32 * round + t));
      end

      // Every way valid, and the cell stuck in the way of the first line
      reqs.delete();
      for (int t = 0; t < NUM_WAYS; t++) begin
        reqs.push_back(l1_request(t % NUM_CORES, REQ_LOAD, stuck_pool[t]));
      end
      directed_wait_all(reqs, 10000, "fill of the set");
      wait_quiet();
      stuck_way = ecc_resident(stuck_pool[0], 1'b0, "first");
      if (stuck_way < 0) continue;
      stuck_line = stuck_pool[0];
      stuck_bit = ecc_field_bit(field, random_range(0, 31));
      @(negedge clk);
      row = ecc_read_tags(stuck_line);
      stuck_value = ~row[stuck_way*TAG_CODE_W+stuck_bit];
      stuck_enable = 1'b1;
      rewrites_before = stuck_rewrites;
      errors_before = stuck_error_cycles;
      what = $sformatf("round %0d: bank %0d set %0d way %0d %s stuck at %0b", round, bank, set,
                       stuck_way, ecc_bit_name(stuck_bit), stuck_value);
      $display("%s", what);

      // The line of the stuck way from every core: shared, written, snooped, written back
      for (int c = 0; c < NUM_CORES; c++) ecc_load(c, stuck_line, what);
      core = round % NUM_CORES;
      ecc_expect_okay(l1_request(core, REQ_STORE, stuck_line, random_line(), '1),
                      {what, ", store"});
      ecc_load((core + 1) % NUM_CORES, stuck_line, what);
      for (int c = 0; c < NUM_CORES; c++) l1_evict(c, stuck_line);

      // Mixed traffic on more lines than the set has ways
      stuck_active = NUM_CORES;
      for (int c = 0; c < NUM_CORES; c++) begin
        fork
          automatic int traffic_core = c;
          stuck_traffic(traffic_core, 40);
        join_none
      end
      while (stuck_active > 0) @(posedge clk);
      wait_quiet();

      // With only the stuck way allowed, every miss evicts the line in it
      foreach (masks[c]) masks[c] = way_bit(stuck_way);
      commit_masks(masks);
      for (int k = 0; k < 2 * NUM_CORES; k++) begin
        fresh = set_line(bank, set, 32'hB000 + 32 * round + k);
        ecc_load(k % NUM_CORES, fresh, {what, ", miss into the stuck way"});
        if (l2_lookup(fresh, entry, found_way)) begin
          tb_check(found_way == stuck_way, $sformatf("%s: %08h allocated in way %0d", what,
                                                     fresh, found_way));
        end else begin
          tb_error($sformatf("%s: %08h not valid in the L2 after its read", what, fresh));
        end
      end

      // Misses from every core at once, all waiting for the one way
      reqs.delete();
      for (int c = 0; c < NUM_CORES; c++) begin
        fresh = set_line(bank, set, 32'hB000 + 32 * round + 2 * NUM_CORES + c);
        reqs.push_back(l1_request(c, REQ_STORE, fresh, random_line(), '1));
        reqs.push_back(l1_request(c, REQ_LOAD, stuck_pool[(c + round) % stuck_pool.size()]));
      end
      directed_wait_all(reqs, 10000, {what, ", concurrent misses"});
      foreach (reqs[i]) begin
        if (reqs[i].error) tb_error($sformatf("%s: request %0d answered SLVERR", what, i));
      end
      wait_quiet();
      commit_all_ways();

      @(negedge clk);
      stuck_enable = 1'b0;
      $display("%s: the design wrote the cell %0d times, entry in error for %0d cycles", what,
               stuck_rewrites - rewrites_before, stuck_error_cycles - errors_before);

      // Each corrected write-back of the row is undone by the cell, so the design must have
      // met the error again after writing it
      if (stuck_rewrites > rewrites_before) scenario_hit("row rewritten over the stuck cell");
    end
    scenario_require("row rewritten over the stuck cell", ROUNDS);
  endtask
