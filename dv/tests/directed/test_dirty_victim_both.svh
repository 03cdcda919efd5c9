// Eviction of a line that is dirty in the L2 and newer and dirty in an L1

  task automatic test_dirty_victim_both();
    addr_t line_x;
    addr_t line_y;
    way_mask_t masks[NUM_CORES];
    longint unsigned writes_before;
    longint unsigned writes_seen;
    int other;
    int evictor;
    tag_entry_t entry;
    int way;

    @(posedge clk);
    set_backpressure(0);
    set_snoop_delay(-1, 0, 6);
    foreach (masks[c]) masks[c] = way_bit(0);
    commit_masks(masks);

    for (int i = 0; i < 24; i++) begin
      line_x = set_line(i, 24 + i / NUM_BANKS, 32'h5000 + i);
      line_y = set_line(i, 24 + i / NUM_BANKS, 32'h5100 + i);
      other = 1 + i % (NUM_CORES - 1);

      // Make X L2-dirty, then give core 0 a newer dirty copy
      if (i % 2 == 0) begin
        l1_store(0, line_x, random_line(), '1);
        l1_clean(0, line_x);
        l1_store_word(0, line_x + 8 * (i % WORDS_PER_LINE), {$urandom, $urandom});
      end else begin
        l1_store(other, line_x, random_line(), '1);
        l1_evict(other, line_x);
        l1_store_word(0, line_x + 8 * (i % WORDS_PER_LINE), {$urandom, $urandom});
      end
      wait_quiet();
      if (l1_state(0, line_x) != L1_UD) begin
        tb_error($sformatf("setup: core 0 holds %08h in %s, UD expected", line_x,
                           state_name(l1_state(0, line_x))));
      end
      if (!l2_lookup(line_x, entry, way)) begin
        tb_error($sformatf("setup: %08h not valid in the L2 while core 0 holds it", line_x));
      end else if (!entry.dirty) begin
        tb_error($sformatf("setup: %08h not L2-dirty after a %s", line_x,
                           (i % 2 == 0) ? "WriteClean" : "WriteBack"));
      end else begin
        scenario_hit("dirty in L2 and L1 evicted");
      end

      // A miss in the same set evicts X, whose newest data is in core 0
      evictor = (i / 2) % NUM_CORES;
      writes_before = u_mem.write_count;
      directed_load(evictor, line_y);
      wait_quiet();
      writes_seen = u_mem.write_count - writes_before;
      tb_check(l1_state(0, line_x) == L1_I, $sformatf(
               "core 0 still holds %08h after its back-invalidation", line_x));
      tb_check(writes_seen == 1, $sformatf(
               "eviction of %08h made %0d memory writes, exactly one expected", line_x,
               writes_seen));
      tb_check(u_mem.read_line(addr_line(line_x)) == shadow.value[addr_line(line_x)],
               $sformatf("memory of %08h after its eviction is not core 0's newest data",
                         line_x));
    end
    commit_all_ways();
    scenario_require("dirty in L2 and L1 evicted", 12);
  endtask
