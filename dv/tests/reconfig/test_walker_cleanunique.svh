// Back-invalidations of the way walker meet CleanUniques of the same lines from the core

  bit walk_finished = 1'b0;

  task automatic test_walker_cleanunique();
    way_mask_t masks[NUM_CORES];
    fl2_tb_req reqs[$];
    fl2_tb_req upgrades[$];
    addr_t lines[$];
    bit upgraded[line_addr_t];
    bit crossed[line_addr_t];
    int unsigned way;
    longint unsigned cycles;
    logic [31:0] status;
    line_addr_t line;

    reconfig_setup();
    set_backpressure(0);
    way = 2;

    // Cores 0 and 1 share every line of the way to retire
    foreach (masks[c]) masks[c] = way_bit(way);
    commit_now(masks);
    for (int i = 0; i < 48; i++) begin
      lines.push_back(set_line(i, 5 + i / NUM_BANKS, 32'hF000 + i));
      reqs.push_back(l1_request(0, REQ_LOAD, lines[i]));
      reqs.push_back(l1_request(1, REQ_LOAD, lines[i]));
    end
    directed_wait_all(reqs, 20000, "shared lines in the way to retire");
    commit_every_way();
    wait_quiet();

    // Core 0 answers snoops slowly and upgrades each line as soon as the walker's
    // CleanInvalid for it arrives, so the CleanUnique is in flight when the snoop is answered
    set_snoop_delay(0, 30, 50);
    l1[0].max_outstanding = 32;
    walk_finished = 1'b0;
    retire_start(way);
    fork
      begin
        retire_finish(30000, 1'b0, status, cycles);
        walk_finished = 1'b1;
      end
    join_none
    while (!walk_finished) begin
      foreach (l1[0].snoops[i]) begin
        line = l1[0].snoops[i].line;
        if (l1[0].snoops[i].kind != ACSNOOP_CLEAN_INVALID || upgraded.exists(line)) continue;
        if (l1[0].get_state(line) != L1_SC || l1[0].busy.exists(line)) continue;
        upgraded[line] = 1'b1;
        upgrades.push_back(l1_request(0, REQ_UPGRADE, line_base(line)));
      end
      foreach (upgraded[key]) begin
        if (!crossed.exists(key) && snoop_waiting(0, key, ACSNOOP_CLEAN_INVALID) &&
            txn_in_flight(0, key, TX_CLEAN_UNIQUE)) begin
          crossed[key] = 1'b1;
          scenario_hit("walker back-invalidation meets CleanUnique");
        end
      end
      @(posedge clk);
    end
    directed_wait_all(upgrades, 10000, "CleanUniques that met the walker");
    set_snoop_delay(0, 0, 4);
    foreach (upgrades[i]) begin
      tb_check(!upgrades[i].error, $sformatf("CleanUnique of %08h answered SLVERR",
                                             upgrades[i].addr));
    end
    $display("%0d upgrades issued against the walk, %0d crossed a walker snoop", upgrades.size(),
             crossed.num());

    // Core 0 stores whatever its copy became, and the others read the result
    reqs.delete();
    foreach (lines[i]) begin
      l1_store_word(0, lines[i] + 8 * (i % WORDS_PER_LINE), {$urandom, $urandom});
      for (int c = 1; c < NUM_CORES; c++) reqs.push_back(l1_request(c, REQ_LOAD, lines[i]));
    end
    directed_wait_all(reqs, 20000, "reads after the upgrades");
    scenario_require("walker back-invalidation meets CleanUnique", 4);
    recommission(way, 1'b0);
  endtask
