// MakeUnique of a line right after its eviction started, with the write-back still open

  task automatic test_makeunique_after_evict();
    fl2_tb_req read_y;
    fl2_tb_req make_unique;
    fl2_tb_req reqs[$];
    addr_t line_x;
    addr_t line_y;
    way_mask_t masks[NUM_CORES];
    longint unsigned writes_before;
    longint unsigned start;
    bit write_done;
    bit counted;
    int requester;
    line_data_t data;

    @(posedge clk);
    set_backpressure(0);
    set_snoop_delay(-1, 0, 4);
    u_mem.set_latency(40, 60);

    // Core 0 allocates in way 0 and core 1 in way 1, so a MakeUnique from core 1 finds a
    // free way at once and only the pending write-back can delay its memory read
    foreach (masks[c]) masks[c] = '1;
    masks[0] = way_bit(0);
    masks[1] = way_bit(1);
    commit_masks(masks);

    for (int i = 0; i < 24; i++) begin
      line_x = set_line(i, 32 + i / NUM_BANKS, 32'h6000 + i);
      line_y = set_line(i, 32 + i / NUM_BANKS, 32'h6100 + i);
      requester = (i % 3 == 2) ? 0 : 1;

      // X L2-dirty in way 0 with no L1 copy
      l1_store(0, line_x, random_line(), '1);
      l1_evict(0, line_x);
      wait_quiet();

      // Y evicts X, and the MakeUnique of X follows a few cycles later
      writes_before = u_mem.write_count;
      read_y = l1_request(0, REQ_LOAD, line_y);
      l1_wait_accepted(read_y);
      repeat (random_range(0, 8)) @(posedge clk);
      data = random_line();
      make_unique = l1_request(requester, REQ_STORE, line_x, data, '1);
      make_unique.via_make_unique = 1'b1;

      start = tb_cycle;
      counted = 1'b0;
      write_done = 1'b0;
      while (!(read_y.done && make_unique.done)) begin
        if (u_mem.write_count > writes_before && !u_mem.write_in_flight(addr_line(line_x))) begin
          write_done = 1'b1;
        end
        if (!counted && !write_done && txn_in_flight(requester, addr_line(line_x), TX_MAKE_UNIQUE) &&
            l1[requester].busy[addr_line(line_x)].accepted) begin
          scenario_hit("MakeUnique taken while its line's write-back is open");
          counted = 1'b1;
        end
        if (tb_cycle - start > 5000) begin
          tb_error($sformatf("MakeUnique of %08h after its eviction not done after 5000 cycles",
                             line_x));
          dump_outstanding();
          finish_test("request did not complete");
        end
        @(posedge clk);
      end
      tb_check(!make_unique.error, $sformatf("MakeUnique of %08h answered with an error", line_x));
      wait_quiet();
      tb_check(l1_state(requester, line_x) == L1_UD, $sformatf(
               "core %0d holds %08h in %s after its full-line store, UD expected", requester,
               line_x, state_name(l1_state(requester, line_x))));

      // Everyone else reads the stored line
      reqs.delete();
      for (int c = 0; c < NUM_CORES; c++) begin
        if (c != requester) reqs.push_back(l1_request(c, REQ_LOAD, line_x));
      end
      directed_wait_all(reqs, 5000, "reads after the MakeUnique");
    end
    commit_all_ways();
    scenario_require("MakeUnique taken while its line's write-back is open", 8);
  endtask
