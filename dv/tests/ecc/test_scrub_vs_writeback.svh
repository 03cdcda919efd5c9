// Scrubber correction racing a full-line WriteBack of the same line

  task automatic test_scrub_vs_writeback();
    localparam int unsigned LINES = 4 * NUM_BANKS;
    localparam int unsigned INTERVAL = 16;
    addr_t lines[LINES];
    int ways[LINES];
    int owners[LINES];
    int unsigned words[LINES];
    longint unsigned due[LINES];
    bit checked[LINES];
    fl2_tb_req reqs[LINES];
    int unsigned rows[$];
    int unsigned issued;
    int unsigned raced;
    longint unsigned start;
    longint unsigned limit;
    int index;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(0);

    // Each line is UniqueDirty in its owner, and the L2 copy is stale and holds the error
    for (int i = 0; i < LINES; i++) begin
      lines[i] = set_line(i, 20 + 3 * (i / NUM_BANKS), 32'h2_8000 + i);
      owners[i] = i % NUM_CORES;
      if (i % 2 == 1) begin
        l1_store(owners[i], lines[i], random_line(), '1);
        l1_evict(owners[i], lines[i]);
      end
      l1_store(owners[i], lines[i], random_line(), '1);
    end
    wait_quiet();
    errlog_clear();
    @(negedge clk);
    foreach (lines[i]) begin
      ways[i] = ecc_resident(lines[i], i % 2 == 1, "held UniqueDirty");
      due[i] = 0;
      checked[i] = 1'b0;
      reqs[i] = null;
      if (ways[i] < 0) continue;
      words[i] = random_range(0, WORDS_PER_LINE - 1);
      ecc_flip_data(lines[i], ways[i], words[i], random_range(0, WORD_W - 1));
      tb_check(l1_state(owners[i], lines[i]) == L1_UD, $sformatf(
               "setup: core %0d does not hold %08h UniqueDirty", owners[i], lines[i]));
    end
    for (int b = 0; b < NUM_BANKS; b++) ecc_watch_reads(b);

    // Nothing else touches these lines, so the first read of a row is the scrubber's. The
    // owner then writes the line back within a few cycles, ahead of the correction pass.
    u_apb.write(ECC_SCRUB_INTERVAL, INTERVAL);
    u_apb.write(ECC_SCRUB_CTRL, 32'h1);
    start = tb_cycle;
    limit = 2 * SETS_PER_BANK * NUM_WAYS * INTERVAL + 2000;
    issued = 0;
    raced = 0;
    foreach (lines[i]) if (ways[i] < 0) issued++;
    while (issued < LINES && tb_cycle - start < limit) begin
      ecc_wait_idle(1);
      for (int b = 0; b < NUM_BANKS; b++) begin
        ecc_take_reads(b, rows);
        foreach (rows[r]) begin
          foreach (lines[i]) begin
            if (ways[i] >= 0 && due[i] == 0 && int'(addr_bank(lines[i])) == b &&
                rows[r] == ecc_data_row(lines[i], ways[i])) begin
              due[i] = tb_cycle + random_range(0, 1);
            end
          end
        end
      end
      foreach (lines[i]) begin
        if (due[i] != 0 && reqs[i] == null && tb_cycle >= due[i]) begin
          reqs[i] = l1_request(owners[i], REQ_EVICT, lines[i]);
          issued++;
        end
        // Taken while the array still held the error: the correction had not landed yet
        if (reqs[i] != null && !checked[i] && reqs[i].accepted) begin
          checked[i] = 1'b1;
          @(negedge clk);
          if (ecc_word_syndrome(ecc_read_data(lines[i], ways[i]), words[i]) != '0) raced++;
        end
      end
    end
    tb_check(issued == LINES, $sformatf("the scrubber reached %0d of %0d lines in %0d cycles",
                                        issued, LINES, tb_cycle - start));
    foreach (reqs[i]) begin
      if (reqs[i] == null) continue;
      directed_wait(reqs[i], 10000, $sformatf("WriteBack of %08h", lines[i]));
      if (!checked[i]) begin
        checked[i] = 1'b1;
        if (ecc_word_syndrome(ecc_read_data(lines[i], ways[i]), words[i]) != '0) raced++;
      end
    end
    $display("%0d of %0d WriteBacks were taken before the correction write", raced, issued);
    tb_check(raced > 0, "no WriteBack reached the block between a scrub read and its correction");

    // The WriteBack data wins: the L2 copy and every read hold it, also after any late
    // correction pass
    wait_quiet();
    wait_cycles(200);
    check_l2_contents("after the scrub and the WriteBacks");
    foreach (lines[i]) begin
      what = $sformatf("line %08h", lines[i]);
      ecc_load((owners[i] + 1) % NUM_CORES, lines[i], what);
    end
    u_apb.write(ECC_SCRUB_CTRL, 32'h0);
    errlog_clear();
  endtask
