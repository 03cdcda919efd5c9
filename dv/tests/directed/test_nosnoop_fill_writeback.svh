// WriteNoSnoops fill a port's write buffer, and their own eviction needs that port's
// WriteBack

  task automatic test_nosnoop_fill_writeback();
    fl2_tb_req writes[$];
    fl2_tb_req write_back;
    fl2_tb_req reqs[$];
    addr_t line_y;
    addr_t lines_z[$];
    way_mask_t masks[NUM_CORES];
    int unsigned count;
    longint unsigned start;
    bit all_done;
    bit counted_snoop;
    bit counted_full;
    int unsigned open_writes;

    @(posedge clk);
    set_backpressure(0);
    set_snoop_delay(-1, 1, 4);
    u_mem.set_latency(30, 60);
    foreach (masks[c]) masks[c] = '1;
    masks[0] = way_bit(0);
    commit_masks(masks);

    for (int i = 0; i < 16; i++) begin
      line_y = set_line(i, 60 + i / NUM_BANKS, 32'hD000 + i);
      count = (i % 2 == 0) ? 4 : WRITE_BUFS - 1;

      // Core 0 holds Y dirty in way 0, its only way
      l1_store(0, line_y, random_line(), '1);
      wait_quiet();

      // NoSnoop writes to other lines of the set, then the WriteBack of Y
      writes.delete();
      lines_z.delete();
      for (int unsigned k = 0; k < count; k++) begin
        lines_z.push_back(set_line(i, 60 + i / NUM_BANKS, 32'hD100 + 16 * i + k));
        writes.push_back(l1_request(0, REQ_WRITE_NOSNOOP, lines_z[k], random_line(), '1));
      end
      start = tb_cycle;
      do begin
        all_done = 1'b1;
        foreach (writes[k]) if (writes[k].last_txn == null && !writes[k].done) all_done = 1'b0;
        if (!all_done) @(posedge clk);
      end while (!all_done && tb_cycle - start < 500);
      write_back = l1_request(0, REQ_EVICT, line_y);

      reqs = writes;
      reqs.push_back(write_back);
      start = tb_cycle;
      counted_snoop = 1'b0;
      counted_full = 1'b0;
      do begin
        all_done = 1'b1;
        foreach (reqs[k]) if (!reqs[k].done) all_done = 1'b0;
        open_writes = 0;
        foreach (writes[k]) if (!writes[k].done) open_writes++;
        if (!counted_full && txn_in_flight(0, addr_line(line_y), TX_WRITE_BACK) &&
            open_writes >= WRITE_BUFS - 1) begin
          scenario_hit("WriteBack presented behind a full set of WriteNoSnoops");
          counted_full = 1'b1;
        end
        if (!counted_snoop && l1[0].snoop_outstanding(addr_line(line_y)) &&
            txn_in_flight(0, addr_line(line_y), TX_WRITE_BACK)) begin
          scenario_hit("back-invalidation waits for a WriteBack behind WriteNoSnoops");
          counted_snoop = 1'b1;
        end
        if (tb_cycle - start > 8000) begin
          tb_error($sformatf("WriteNoSnoops and the WriteBack of %08h not done after 8000 cycles",
                             line_y));
          dump_outstanding();
          finish_test("request did not complete");
        end
        if (!all_done) @(posedge clk);
      end while (!all_done);

      // The lines read back as written
      wait_quiet();
      reqs.delete();
      reqs.push_back(l1_request(NUM_CORES - 1, REQ_LOAD, line_y));
      foreach (lines_z[k]) reqs.push_back(l1_request(NUM_CORES - 1, REQ_LOAD, lines_z[k]));
      directed_wait_all(reqs, 8000, "reads after the NoSnoop writes");
    end
    commit_all_ways();
    scenario_require("WriteBack presented behind a full set of WriteNoSnoops", 4);
    scenario_require("back-invalidation waits for a WriteBack behind WriteNoSnoops", 2);
  endtask
