// Scrubber corrections in idle lines

  task automatic test_scrub_idle();
    localparam int unsigned LINES = 16;
    localparam int unsigned INTERVAL = 16;
    addr_t lines[LINES];
    int ways[LINES];
    int way;
    bit in_tag[LINES];
    int unsigned words[LINES];
    int unsigned code_bit;
    int unsigned remaining;
    int unsigned reads_seen[NUM_BANKS];
    int unsigned rows[$];
    longint unsigned start;
    longint unsigned limit;
    longint unsigned transactions_before;
    int unsigned memory_before;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(0);

    // Clean and L2-dirty lines in every bank, none held by an L1
    for (int i = 0; i < LINES; i++) begin
      lines[i] = set_line(i, 3 + 5 * (i / NUM_BANKS), 32'h2_7000 + i);
      if (i % 2 == 0) begin
        directed_load(i % NUM_CORES, lines[i]);
        l1_drop(i % NUM_CORES, lines[i]);
      end else begin
        l1_store(i % NUM_CORES, lines[i], random_line(), '1);
        l1_evict(i % NUM_CORES, lines[i]);
      end
    end
    wait_quiet();
    for (int b = 0; b < NUM_BANKS; b++) begin
      ecc_watch_reads(b);
      reads_seen[b] = 0;
    end

    // The read watch sees a demand hit, so silence later means no scrub read
    way = ecc_resident(lines[1], 1'b1, "watched");
    if (way >= 0) begin
      ecc_load(0, lines[1], "demand read before the scrub");
      l1_drop(0, lines[1]);
      ecc_take_reads(addr_bank(lines[1]), rows);
      tb_check(ecc_data_row(lines[1], way) inside {rows}, $sformatf(
               "read watch missed the demand read of row %0d in bank %0d",
               ecc_data_row(lines[1], way), addr_bank(lines[1])));
      wait_quiet();
    end
    for (int b = 0; b < NUM_BANKS; b++) ecc_take_reads(b, rows);
    errlog_clear();
    u_apb.write(ECC_IRQ_ENABLE, 32'h1);

    @(negedge clk);
    foreach (lines[i]) begin
      ways[i] = ecc_resident(lines[i], i % 2 == 1, "idle");
      if (ways[i] < 0) continue;
      in_tag[i] = i % 4 >= 2;
      if (in_tag[i]) begin
        ecc_flip_tag(lines[i], ways[i], random_range(0, TAG_CODE_W - 1));
      end else begin
        words[i] = random_range(0, WORDS_PER_LINE - 1);
        ecc_flip_data(lines[i], ways[i], words[i], random_range(0, ECC_WORD_CODE_W - 1));
      end
    end

    // Two full passes of a bank at the shortest interval, with room to spare
    transactions_before = transaction_count();
    memory_before = u_mem.read_count + u_mem.write_count;
    u_apb.write(ECC_SCRUB_INTERVAL, INTERVAL);
    u_apb.write(ECC_SCRUB_CTRL, 32'h1);
    start = tb_cycle;
    limit = 2 * SETS_PER_BANK * NUM_WAYS * INTERVAL + 2000;
    do begin
      ecc_wait_idle(256);
      remaining = 0;
      foreach (lines[i]) begin
        if (ways[i] < 0) continue;
        if (in_tag[i] && ecc_tag_syndrome(ecc_tag_code(lines[i], ways[i])) != '0) remaining++;
        if (!in_tag[i] && ecc_word_syndrome(ecc_read_data(lines[i], ways[i]), words[i]) != '0) begin
          remaining++;
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        ecc_take_reads(b, rows);
        reads_seen[b] += rows.size();
      end
    end while (remaining > 0 && tb_cycle - start < limit);
    $display("scrubber: %0d of %0d errors left after %0d cycles, data reads per bank %p",
             remaining, LINES, tb_cycle - start, reads_seen);
    tb_check(remaining == 0, $sformatf("%0d planted errors still in the arrays after %0d cycles",
                                       remaining, tb_cycle - start));
    for (int b = 0; b < NUM_BANKS; b++) begin
      tb_check(reads_seen[b] > 0, $sformatf("bank %0d: the scrubber read no data row", b));
    end
    tb_check(transaction_count() == transactions_before, "an L1 sent a request during the scrub");
    tb_check(u_mem.read_count + u_mem.write_count == memory_before,
             "the scrubber made memory traffic for single-bit errors");

    // Logged as corrected errors, one per line at least
    what = "scrubber";
    errlog_expect_count(ECC_ERR_CORRECTED, LINES, 2 * LINES, what);
    errlog_expect_count(ECC_ERR_UNCORRECTABLE, 0, 0, what);
    reg_expect(ECC_ERR_STATUS, 32'h3, 32'h3, "log after many errors");
    irq_expect(IRQ_CORRECTED, 1'b1, what);

    u_apb.write(ECC_SCRUB_CTRL, 32'h0);
    u_apb.write(ECC_IRQ_ENABLE, 32'h0);
    errlog_clear();

    // The corrected lines still hold the latest data
    check_l2_contents("after the scrub");
  endtask
