// A WriteClean merged into a busy line keeps its writer as a holder

  task automatic test_writeclean_merge();
    fl2_tb_req write_clean;
    fl2_tb_req read_a;
    fl2_tb_req reqs[$];
    addr_t line_a;
    int reader;
    tag_entry_t entry;
    int found_way;

    @(posedge clk);
    set_backpressure(0);
    set_snoop_delay(-1, 1, 4);
    l1[0].snoop_keep_pct = 100;

    for (int i = 0; i < 32; i++) begin
      line_a = set_line(i, 4 + i / NUM_BANKS, 32'hA000 + i);
      reader = 1 + i % (NUM_CORES - 1);

      // Core 0 holds A dirty and cleans it while the reader's ReadShared snoops it
      l1_store(0, line_a, random_line(), '1);
      set_valid_gaps(0, 0, 0, random_range(60, 90), 0, 0);
      start_slow_write(REQ_CLEAN, line_a, write_clean);
      repeat (random_range(0, 3)) @(posedge clk);
      read_a = l1_request(reader, REQ_LOAD, line_a);
      reqs.delete();
      reqs.push_back(write_clean);
      reqs.push_back(read_a);
      watch_write_snoop(reqs, addr_line(line_a), "ReadShared snoop meets WriteClean", 5000);
      set_valid_gaps(0, 0, 0, 0, 0, 0);
      wait_quiet();

      // Core 0 kept a copy, so the L2 must still list it
      if (l1_state(0, line_a) != L1_I) begin
        if (!l2_lookup(line_a, entry, found_way)) begin
          tb_error($sformatf("%08h held by core 0 but not valid in the L2", line_a));
        end else begin
          tb_check(entry.holders[0], $sformatf(
                   "%08h: core 0 holds it in %s after its merged WriteClean, L2 holders %b",
                   line_a, state_name(l1_state(0, line_a)), entry.holders));
        end
      end

      // The reader upgrades, which must invalidate core 0
      l1_upgrade(reader, line_a);
      tb_check(l1_state(0, line_a) == L1_I, $sformatf(
               "core 0 still holds %08h in %s after core %0d's CleanUnique", line_a,
               state_name(l1_state(0, line_a)), reader));
      l1_store_word(reader, line_a + 8 * (i % WORDS_PER_LINE), {$urandom, $urandom});
      reqs.delete();
      reqs.push_back(l1_request(0, REQ_LOAD, line_a));
      directed_wait_all(reqs, 5000, "core 0 read after the upgrade");
    end
    l1[0].snoop_keep_pct = 50;
    scenario_require("ReadShared snoop meets WriteClean", 6);
  endtask
