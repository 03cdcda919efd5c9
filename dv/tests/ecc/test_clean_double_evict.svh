// Clean lines with a double-bit error that are evicted or cleaned out by address

  task automatic test_clean_double_evict();
    localparam int unsigned ROUNDS = 8;
    localparam int unsigned WAY = 6;
    addr_t line;
    int core;
    int holder;
    int requester;
    int way;
    int found_way;
    int unsigned word;
    int unsigned kind;
    int unsigned writes_before;
    tag_entry_t entry;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(1);

    for (int round = 0; round < ROUNDS; round++) begin
      kind = round % 4;
      core = round % NUM_CORES;
      holder = (kind % 2 == 1) ? (core + 1) % NUM_CORES : -1;
      requester = (core + 1) % NUM_CORES;
      line = set_line(round, 36 + round / NUM_BANKS, 32'h3_4000 + round);

      // Kinds: 0 and 1 evicted by a miss, 2 and 3 CleanInvalid by address, odd kinds with
      // a shared copy in an L1
      ecc_place(core, line, WAY, 1'b0);
      if (holder >= 0) directed_load(holder, line);
      wait_quiet();
      way = ecc_resident(line, 1'b0, "clean");
      if (way != WAY) tb_error($sformatf("setup: line %08h placed in way %0d, not %0d", line, way,
                                         WAY));
      if (way < 0) continue;
      errlog_clear();
      double_plant(line, way, round, word);
      writes_before = mem_writes(line);
      what = $sformatf("round %0d: clean line %08h way %0d word %0d, %0s, %0s", round, line, way,
                       word, holder >= 0 ? "shared by an L1" : "held by no L1",
                       kind < 2 ? "evicted" : "CleanInvalid");
      $display("%s", what);

      if (kind < 2) begin
        ecc_evict(core, line, way, 32'h3_4100 + round, what);
      end else begin
        ecc_expect_okay(l1_request(requester, REQ_CLEAN_INVALID, line), what);
        wait_quiet();
      end

      // Gone without a write, and nobody told of an error
      if (l2_lookup(line, entry, found_way)) begin
        tb_error($sformatf("%s: the line is still in way %0d", what, found_way));
      end
      tb_check(mem_writes(line) == writes_before, $sformatf(
               "%s: the clean line was written to memory", what));
      if (holder >= 0) begin
        tb_check(l1_state(holder, line) == L1_I, $sformatf("%s: core %0d still holds it in %s",
                                                           what, holder,
                                                           state_name(l1_state(holder, line))));
      end
      ecc_expect_nothing_lost(what);
      errlog_expect_count(ECC_ERR_UNCORRECTABLE, 0, 1, what);

      // Memory still has the line
      ecc_load(requester, line, {what, ", ReadShared afterwards"});
      wait_quiet();
    end
    errlog_clear();
  endtask
