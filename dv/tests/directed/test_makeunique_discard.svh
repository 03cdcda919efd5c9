// A MakeUnique response discarded by a snoop must not expose stale data

  task automatic test_makeunique_discard();
    fl2_tb_req read_z;
    fl2_tb_req make_unique;
    fl2_tb_req store;
    fl2_tb_req reqs[$];
    addr_t line_x;
    addr_t line_z;
    int other;
    longint unsigned start;
    bit counted;
    fl2_tb_txn txn;

    @(posedge clk);
    set_backpressure(0);
    set_snoop_delay(-1, 1, 4);
    u_mem.set_latency(55, 60);

    // Core 0 reads on one ID, so a slow miss holds back the response of a later MakeUnique
    set_ids(0, 3, 3, 0, 15);

    for (int i = 0; i < 24; i++) begin
      line_x = set_line(i, 36 + i / NUM_BANKS, 32'hB000 + i);
      line_z = set_line(i + 1, 44 + i / NUM_BANKS, 32'hB100 + i);
      other = 1 + i % (NUM_CORES - 1);

      // X resident and shared by the other core
      directed_load(other, line_x);
      if (i % 2 == 1) l1_store_word(other, line_x, {$urandom, $urandom});
      wait_quiet();

      read_z = l1_request(0, REQ_LOAD, line_z);
      l1_wait_accepted(read_z);
      make_unique = l1_request(0, REQ_STORE, line_x, random_line(), '1);
      make_unique.via_make_unique = 1'b1;

      // Once the block has taken the MakeUnique, the other core writes X again
      start = tb_cycle;
      while (!(make_unique.done || (l1[0].busy.exists(addr_line(line_x)) &&
                                    l1[0].busy[addr_line(line_x)].accepted))) begin
        if (tb_cycle - start > 2000) break;
        @(posedge clk);
      end
      repeat (random_range(4, 16)) @(posedge clk);
      store = l1_request(other, REQ_STORE, line_x, random_line(),
                         line_strb_t'(8'hFF) << (8 * (i % WORDS_PER_LINE)));

      start = tb_cycle;
      counted = 1'b0;
      while (!(read_z.done && make_unique.done && store.done)) begin
        if (!counted && l1[0].snoop_outstanding(addr_line(line_x)) &&
            l1[0].busy.exists(addr_line(line_x))) begin
          txn = l1[0].busy[addr_line(line_x)];
          if (txn.kind == TX_MAKE_UNIQUE && txn.accepted && txn.beats == 0) begin
            scenario_hit("snoop meets an unsent MakeUnique response");
            counted = 1'b1;
          end
        end
        if (tb_cycle - start > 6000) begin
          tb_error($sformatf("MakeUnique of %08h and the competing store not done", line_x));
          dump_outstanding();
          finish_test("request did not complete");
        end
        @(posedge clk);
      end
      tb_check(!make_unique.error && !store.error, "MakeUnique or store answered with an error");

      // Both cores and a third read the final value
      reqs.delete();
      for (int c = 0; c < NUM_CORES; c++) reqs.push_back(l1_request(c, REQ_LOAD, line_x));
      directed_wait_all(reqs, 5000, "reads after the MakeUnique");
    end
    set_ids(0, 0, 15, 0, 15);
    scenario_require("snoop meets an unsent MakeUnique response", 6);
  endtask
