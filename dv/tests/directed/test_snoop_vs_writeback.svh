// Snoops and back-invalidations that meet a WriteBack or WriteClean of the snooped line

  // Waits for the requests while watching core 0 for a snoop of line that arrives while
  // its write of that line is on AW or buffered in the block
  task automatic watch_write_snoop(ref fl2_tb_req reqs[$], input line_addr_t line,
                                   input string scenario, input int unsigned limit);
    longint unsigned start;
    bit all_done;
    bit counted;
    start = tb_cycle;
    counted = 1'b0;
    do begin
      all_done = 1'b1;
      foreach (reqs[i]) if (!reqs[i].done) all_done = 1'b0;
      if (!counted && l1[0].snoop_outstanding(line) &&
          (txn_in_flight(0, line, TX_WRITE_BACK) || txn_in_flight(0, line, TX_WRITE_CLEAN))) begin
        scenario_hit(scenario);
        counted = 1'b1;
      end
      if (tb_cycle - start > limit) begin
        tb_error($sformatf("%s: requests not done after %0d cycles", scenario, limit));
        dump_outstanding();
        finish_test("request did not complete");
      end
      if (!all_done) @(posedge clk);
    end while (!all_done);
    foreach (reqs[i]) if (reqs[i].aborted) tb_error($sformatf("%s: request aborted", scenario));
  endtask

  // Starts the write of core 0 and waits until it is presented on AW
  task automatic start_slow_write(input req_kind_e kind, input addr_t addr,
                                  output fl2_tb_req req);
    longint unsigned start;
    req = l1_request(0, kind, addr);
    start = tb_cycle;
    while (!txn_in_flight(0, addr_line(addr), kind == REQ_EVICT ? TX_WRITE_BACK : TX_WRITE_CLEAN)) begin
      if (req.done || tb_cycle - start > 200) break;
      @(posedge clk);
    end
  endtask

  task automatic test_snoop_vs_writeback();
    fl2_tb_req reqs[$];
    fl2_tb_req write_req;
    addr_t line_x;
    addr_t line_y;
    req_kind_e write_kind;
    string write_name;
    int reader;
    line_data_t data;
    way_mask_t masks[NUM_CORES];

    @(posedge clk);
    set_backpressure(0);
    set_snoop_delay(-1, 1, 4);

    // A request from another core snoops core 0 while its write of the line is in flight.
    // Core 0 sends its W beats slowly to keep the write open.
    for (int i = 0; i < 32; i++) begin
      line_x = set_line(i, 20 + i / NUM_BANKS, 32'h3000 + i);
      write_kind = (i % 2 == 0) ? REQ_EVICT : REQ_CLEAN;
      write_name = (i % 2 == 0) ? "WriteBack" : "WriteClean";
      reader = 1 + (i / 2) % (NUM_CORES - 1);
      l1_store(0, line_x, random_line(), '1);
      set_valid_gaps(0, 0, 0, random_range(60, 90), 0, 0);
      start_slow_write(write_kind, line_x, write_req);
      repeat (random_range(0, 3)) @(posedge clk);
      reqs.delete();
      reqs.push_back(write_req);
      if ((i / 4) % 2 == 0) begin
        reqs.push_back(l1_request(reader, REQ_STORE, line_x, random_line(),
                                  line_strb_t'(8'hFF) << (8 * (i % WORDS_PER_LINE))));
      end else begin
        reqs.push_back(l1_request(reader, REQ_LOAD, line_x));
      end
      watch_write_snoop(reqs, addr_line(line_x), {"snoop meets ", write_name}, 5000);
      set_valid_gaps(0, 0, 0, 0, 0, 0);

      // Everyone reads the line back
      reqs.delete();
      for (int c = 0; c < NUM_CORES; c++) reqs.push_back(l1_request(c, REQ_LOAD, line_x));
      directed_wait_all(reqs, 5000, "reads after the crossing");
    end

    // A miss of another core evicts the line while core 0 writes it back. Every core
    // allocates in way 0 only, so the victim is known.
    foreach (masks[c]) masks[c] = way_bit(0);
    commit_masks(masks);
    for (int i = 0; i < 32; i++) begin
      line_x = set_line(i, 40 + i / NUM_BANKS, 32'h3100 + i);
      line_y = set_line(i, 40 + i / NUM_BANKS, 32'h3200 + i);
      write_kind = (i % 2 == 0) ? REQ_EVICT : REQ_CLEAN;
      write_name = (i % 2 == 0) ? "WriteBack" : "WriteClean";
      reader = 1 + (i / 2) % (NUM_CORES - 1);
      data = random_line();
      l1_store(0, line_x, data, '1);
      set_valid_gaps(0, 0, 0, random_range(60, 90), 0, 0);
      start_slow_write(write_kind, line_x, write_req);
      repeat (random_range(0, 3)) @(posedge clk);
      reqs.delete();
      reqs.push_back(write_req);
      reqs.push_back(l1_request(reader, REQ_LOAD, line_y));
      watch_write_snoop(reqs, addr_line(line_x), {"back-invalidation meets ", write_name},
                        5000);
      set_valid_gaps(0, 0, 0, 0, 0, 0);
      wait_quiet();

      // The eviction must have written core 0's data to memory
      tb_check(l1_state(0, line_x) == L1_I, $sformatf(
               "core 0 still holds line %08h after its eviction", line_x));
      if (!shadow.pending(addr_line(line_x))) begin
        tb_check(u_mem.read_line(addr_line(line_x)) == shadow.value[addr_line(line_x)],
                 $sformatf("memory of evicted line %08h does not hold the data of its %s",
                           line_x, write_name));
      end
    end
    commit_all_ways();

    scenario_require("snoop meets WriteBack", 3);
    scenario_require("snoop meets WriteClean", 3);
    scenario_require("back-invalidation meets WriteBack", 3);
    scenario_require("back-invalidation meets WriteClean", 3);
  endtask
