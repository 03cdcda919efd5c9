// Back-invalidation of a line meeting a CleanUnique of the same line from the core

  task automatic test_backinval_vs_cleanunique();
    fl2_tb_req upgrade;
    fl2_tb_req read_y;
    fl2_tb_req reqs[$];
    addr_t line_x;
    addr_t line_y;
    way_mask_t masks[NUM_CORES];
    longint unsigned start;
    bit crossed;
    int evictor;
    tag_entry_t entry;
    int found_way;

    @(posedge clk);
    set_backpressure(0);
    foreach (masks[c]) masks[c] = way_bit(0);
    commit_masks(masks);

    for (int i = 0; i < 32; i++) begin
      line_x = set_line(i, 8 + i / NUM_BANKS, 32'h9000 + i);
      line_y = set_line(i, 8 + i / NUM_BANKS, 32'h9100 + i);
      evictor = 1 + i % (NUM_CORES - 1);

      // Core 0 holds X shared in way 0
      directed_load(0, line_x);
      wait_quiet();

      // Another core's miss evicts X while core 0 upgrades it, in either order
      set_snoop_delay(0, 2, 8);
      if (i % 2 == 0) begin
        read_y = l1_request(evictor, REQ_LOAD, line_y);
        repeat (random_range(0, 6)) @(posedge clk);
        upgrade = l1_request(0, REQ_UPGRADE, line_x);
      end else begin
        upgrade = l1_request(0, REQ_UPGRADE, line_x);
        repeat (random_range(0, 3)) @(posedge clk);
        read_y = l1_request(evictor, REQ_LOAD, line_y);
      end

      start = tb_cycle;
      crossed = 1'b0;
      while (!(upgrade.done && read_y.done)) begin
        if (!crossed && snoop_waiting(0, addr_line(line_x), ACSNOOP_CLEAN_INVALID) &&
            txn_in_flight(0, addr_line(line_x), TX_CLEAN_UNIQUE)) begin
          scenario_hit("back-invalidation meets CleanUnique");
          crossed = 1'b1;
        end
        if (tb_cycle - start > 5000) begin
          tb_error($sformatf("CleanUnique of %08h against its eviction not done after 5000 cycles",
                             line_x));
          dump_outstanding();
          finish_test("request did not complete");
        end
        @(posedge clk);
      end
      set_snoop_delay(0, 0, 4);
      tb_check(!upgrade.error, $sformatf("CleanUnique of %08h answered with an error", line_x));

      // The CleanUnique that lost its copy missed, filled and made core 0 the owner
      if (crossed) begin
        if (!l2_lookup(line_x, entry, found_way)) begin
          tb_error($sformatf("%08h not valid in the L2 after a CleanUnique that met its eviction",
                             line_x));
        end else begin
          tb_check(entry.holders[0] && entry.owner_valid && entry.owner == core_idx_t'(0),
                   $sformatf("%08h after CleanUnique: holders %b owner %0s%0d, core 0 owner expected",
                             line_x, entry.holders, entry.owner_valid ? "" : "none, ", entry.owner));
        end
      end

      // Core 0 stores, whatever its copy became, and the others read the result
      l1_store_word(0, line_x + 8 * (i % WORDS_PER_LINE), {$urandom, $urandom});
      reqs.delete();
      for (int c = 1; c < NUM_CORES; c++) reqs.push_back(l1_request(c, REQ_LOAD, line_x));
      directed_wait_all(reqs, 5000, "reads after the upgrade");
    end
    commit_all_ways();
    scenario_require("back-invalidation meets CleanUnique", 6);
  endtask
