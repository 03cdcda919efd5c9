// A core whose working set fits its own ways keeps every line while its neighbours stream

  localparam int unsigned ISOLATED_WAYS = NUM_WAYS / 4;
  localparam int unsigned ISOLATED_FIRST_SET = 30;
  localparam int unsigned ISOLATED_SETS = 4;

  // Neighbours stream through core 0's sets and through lines elsewhere, with stores and
  // write-backs
  bit stream_stop = 1'b0;

  task automatic stream_core(int core);
    fl2_tb_req live[$];
    addr_t addr;
    int unsigned n;
    n = 0;
    while (!stream_stop) begin
      for (int i = live.size() - 1; i >= 0; i--) if (live[i].done) live.delete(i);
      if (live.size() < 6) begin
        if (n % 3 == 2) begin
          addr = set_line(n, 40 + n % 8, 32'h7000 + 64 * core + n);
        end else begin
          addr = set_line(n, ISOLATED_FIRST_SET + (n / NUM_BANKS) % ISOLATED_SETS,
                          32'h8000 + 1024 * core + n);
        end
        if (n % 4 == 0) live.push_back(l1_request(core, REQ_STORE, addr, random_line(), '1));
        else live.push_back(l1_request(core, REQ_LOAD, addr));
        if (n % 5 == 0) live.push_back(l1_request(core, REQ_EVICT, addr));
        n++;
      end
      @(posedge clk);
    end
    foreach (live[i]) l1_wait(live[i]);
  endtask

  task automatic test_commit_isolation();
    way_mask_t masks[NUM_CORES];
    way_mask_t own;
    addr_t lines[$];
    fl2_tb_req reqs[$];
    int unsigned streams_done;
    int way;
    longint unsigned window;
    int unsigned snoops;
    int unsigned refetches;
    int unsigned neighbour_fills;
    int unsigned rounds;
    int unsigned misplaced;
    bit mine[line_addr_t];
    fl2_sram_backdoor_pkg::bd_row_t row;
    tag_entry_t entry;
    addr_t stranger;

    reconfig_setup();
    set_backpressure(1);
    own = way_mask_t'((1 << ISOLATED_WAYS) - 1);
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int s = 0; s < ISOLATED_SETS; s++) begin
        for (int t = 0; t < ISOLATED_WAYS; t++) begin
          lines.push_back(set_line(b, ISOLATED_FIRST_SET + s, 32'h6000 + 16 * t + s));
        end
      end
    end

    // Every core starts with every way, and the neighbours are already streaming when the
    // masks change
    stream_stop = 1'b0;
    streams_done = 0;
    for (int c = 1; c < NUM_CORES; c++) begin
      fork
        automatic int core = c;
        begin
          stream_core(core);
          streams_done++;
        end
      join_none
    end
    foreach (lines[i]) reqs.push_back(l1_request(0, REQ_LOAD, lines[i]));
    directed_wait_all(reqs, 20000, "core 0 warm-up");
    foreach (masks[c]) masks[c] = (c == 0) ? own : ~own;
    commit_now(masks);

    // Core 0 takes over its ways: lines of other cores left there from before the commit
    // are cleaned out, and lines of core 0 sitting elsewhere are flushed and read again.
    // The victim among valid ways is only a hint, so a read could otherwise push out
    // another line of core 0.
    for (int pass = 0; pass < 8; pass++) begin
      reqs.delete();
      foreach (lines[i]) mine[addr_line(lines[i])] = 1'b1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int s = 0; s < ISOLATED_SETS; s++) begin
          row = fl2_sram_backdoor_pkg::bd_read_row(tag_ram_path(b), ISOLATED_FIRST_SET + s);
          for (int w = 0; w < ISOLATED_WAYS; w++) begin
            if (!decode_tag_code(row[w*TAG_CODE_W+:TAG_CODE_W], entry) || !entry.valid) continue;
            stranger = make_addr(b, ISOLATED_FIRST_SET + s, entry.tag);
            if (mine.exists(addr_line(stranger))) continue;
            reqs.push_back(l1_request(0, REQ_CLEAN_INVALID, stranger));
          end
        end
      end
      directed_wait_all(reqs, 20000, "clearing core 0's ways");
      reqs.delete();
      misplaced = 0;
      foreach (lines[i]) begin
        way = l2_way(lines[i]);
        if (way >= 0 && own[way]) continue;
        misplaced++;
        reqs.push_back(l1_request(0, REQ_EVICT, lines[i]));
        reqs.push_back(l1_request(0, REQ_CLEAN_INVALID, lines[i]));
        reqs.push_back(l1_request(0, REQ_LOAD, lines[i]));
      end
      directed_wait_all(reqs, 20000, "core 0 moving into its ways");
      if (misplaced == 0) break;
    end
    // The measured window: core 0 reads, writes and writes back its lines while the
    // neighbours keep streaming. No snoop may reach core 0 and no line of it may be read
    // from memory again.
    window = tb_cycle;
    rounds = 0;
    while (tb_cycle - window < 6000) begin
      reqs.delete();
      foreach (lines[i]) begin
        case ((rounds + i) % 4)
          0: reqs.push_back(l1_request(0, REQ_DROP, lines[i]));
          1: reqs.push_back(l1_request(0, REQ_LOAD, lines[i]));
          2: reqs.push_back(l1_request(0, REQ_STORE, lines[i], random_line(), '1));
          default: reqs.push_back(l1_request(0, REQ_EVICT, lines[i]));
        endcase
        reqs.push_back(l1_request(0, REQ_LOAD, lines[i]));
      end
      directed_wait_all(reqs, 20000, "core 0 working set");
      rounds++;
    end
    stream_stop = 1'b1;
    while (streams_done < NUM_CORES - 1) @(posedge clk);
    wait_quiet();

    snoops = 0;
    foreach (snoop_log[i]) if (snoop_log[i].core == 0 && snoop_log[i].cycle >= window) snoops++;
    refetches = 0;
    foreach (lines[i]) refetches += memory_reads_of(addr_line(lines[i]), window);
    neighbour_fills = 0;
    foreach (allocation_log[i]) begin
      if (allocation_log[i].cycle >= window && allocation_log[i].set >= ISOLATED_FIRST_SET &&
          allocation_log[i].set < ISOLATED_FIRST_SET + ISOLATED_SETS) begin
        neighbour_fills++;
      end
    end
    $display("isolation: %0d cycles, %0d lines of core 0 in ways %b, %0d rounds, %0d neighbour fills in its sets, %0d snoops to core 0, %0d re-fetches",
             tb_cycle - window, lines.size(), own, rounds, neighbour_fills, snoops, refetches);
    tb_check(snoops == 0, $sformatf("core 0 was snooped %0d times while its lines fit its ways",
                                    snoops));
    tb_check(refetches == 0, $sformatf("%0d lines of core 0 were read from memory again",
                                       refetches));
    tb_check(neighbour_fills >= NUM_BANKS * ISOLATED_SETS * NUM_WAYS / 2, $sformatf(
             "only %0d neighbour fills in core 0's sets, the neighbours did not evict there",
             neighbour_fills));
    commit_every_way();
  endtask
