// Live commits of random masks under miss traffic, every fill checked against the masks

  function automatic way_mask_t random_mask();
    way_mask_t mask;
    mask = way_mask_t'({$urandom, $urandom});
    if (chance(30)) mask = way_bit(random_range(0, NUM_WAYS - 1));
    if (mask == '0) mask = way_bit(random_range(0, NUM_WAYS - 1));
    return mask;
  endfunction

  task automatic test_commit_alloc();
    way_mask_t masks[NUM_CORES];
    logic [31:0] status;
    int unsigned commits;
    int unsigned prior;
    int unsigned under_new;

    reconfig_setup();
    set_backpressure(1);
    traffic_pool.delete();
    for (int s = 0; s < 2 * NUM_BANKS; s++) begin
      for (int t = 0; t < NUM_WAYS + 4; t++) begin
        traffic_pool.push_back(set_line(s, 12 + s / NUM_BANKS, 32'h5000 + 16 * s + t));
      end
    end
    traffic_start(test_seed);

    // Commits back to back while the cores miss, each checked once it is done
    commits = 0;
    under_new = 0;
    for (int round = 0; round < 24; round++) begin
      wait_cycles(random_range(50, 400));
      foreach (masks[c]) masks[c] = (round == 23) ? way_mask_t'('1) : random_mask();
      if (u_mem.outstanding() > 0) scenario_hit("commit while memory reads are in flight");
      commit_start(masks);
      commit_finish(masks, 1'b0, 5000, status);
      commits++;
      prior = allocation_log.size();
      wait_cycles(random_range(100, 300));
      under_new += allocation_log.size() - prior;
    end
    traffic_end();
    wait_quiet();

    $display("%0d commits, %0d fills checked, %0d of them under freshly committed masks, %0d with no requester in flight",
             commits, allocation_log.size(), under_new, alloc_unattributed);
    tb_check(under_new >= 50, $sformatf("only %0d fills landed after the commits", under_new));
    scenario_require("commit while memory reads are in flight", 5);
  endtask
