// Same-ID reads to one set when the reader may allocate in one way only

  task automatic test_same_id_one_way();
    fl2_tb_req reqs[$];
    fl2_tb_req read_b;
    fl2_tb_req read_a;
    addr_t line_a;
    addr_t line_b;
    way_mask_t masks[NUM_CORES];
    longint unsigned start;
    bit counted;
    fl2_tb_txn txn;

    @(posedge clk);
    set_backpressure(0);
    set_snoop_delay(-1, 1, 4);
    u_mem.set_latency(30, 60);
    foreach (masks[c]) masks[c] = '1;
    masks[0] = way_bit(0);
    commit_masks(masks);
    set_ids(0, 5, 5, 0, 15);

    for (int i = 0; i < 24; i++) begin
      line_a = set_line(i, 16 + i / NUM_BANKS, 32'h4000 + i);
      line_b = set_line(i, 16 + i / NUM_BANKS, 32'h4100 + i);

      // A sits in way 0, the only way core 0 may use; core 0 dropped its copy silently.
      // Every other round another core holds A as well.
      directed_load(0, line_a);
      l1_drop(0, line_a);
      if (i % 2 == 1) directed_load(1, line_a);
      wait_quiet();

      // B misses and must evict A, while the read of A waits behind B on the same ID
      read_b = l1_request(0, REQ_LOAD, line_b);
      l1_wait_accepted(read_b);
      repeat (random_range(0, 4)) @(posedge clk);
      read_a = l1_request(0, REQ_LOAD, line_a);

      start = tb_cycle;
      counted = 1'b0;
      while (!(read_a.done && read_b.done)) begin
        if (!counted && l1[0].snoop_outstanding(addr_line(line_a)) &&
            l1[0].busy.exists(addr_line(line_a))) begin
          txn = l1[0].busy[addr_line(line_a)];
          if (txn.kind == TX_READ_SHARED && txn.accepted && txn.beats == 0) begin
            scenario_hit("snoop of a read whose response is not sent");
            counted = 1'b1;
          end
        end
        if (tb_cycle - start > 5000) begin
          tb_error($sformatf("same-ID reads of %08h and %08h not done after 5000 cycles",
                             line_b, line_a));
          dump_outstanding();
          finish_test("request did not complete");
        end
        @(posedge clk);
      end
      if (read_a.error || read_b.error) tb_error("same-ID read answered with an error");

      // The set now holds one of them for core 0; both read back correctly from another core
      reqs.delete();
      reqs.push_back(l1_request(NUM_CORES - 1, REQ_LOAD, line_a));
      reqs.push_back(l1_request(NUM_CORES - 1, REQ_LOAD, line_b));
      directed_wait_all(reqs, 5000, "reads of the same-ID lines from another core");
    end
    set_ids(0, 0, 15, 0, 15);
    commit_all_ways();
    scenario_require("snoop of a read whose response is not sent", 4);
  endtask
