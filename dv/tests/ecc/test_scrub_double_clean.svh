// Double-bit errors that the scrubber finds in clean lines, with and without an L1 copy

  task automatic test_scrub_double_clean();
    localparam int unsigned LINES = 8;
    localparam int unsigned INTERVAL = 16;
    addr_t lines[LINES];
    int ways[LINES];
    int unsigned words[LINES];
    int holder[LINES];
    int unsigned reads_before[LINES];
    int unsigned remaining;
    int found_way;
    int reader;
    longint unsigned start;
    longint unsigned limit;
    longint unsigned transactions_before;
    longint unsigned writes_before;
    logic [31:0] count;
    logic [31:0] info;
    logic [31:0] address;
    bit known_line;
    tag_entry_t entry;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(0);

    // Even lines stay shared by one core, odd lines are held by none
    for (int i = 0; i < LINES; i++) begin
      lines[i] = set_line(i, 9 + 3 * (i / NUM_BANKS), 32'h3_1000 + i);
      if (i % 2 == 0) begin
        holder[i] = i % NUM_CORES;
        directed_load(holder[i], lines[i]);
      end else begin
        holder[i] = -1;
        ecc_clean_unheld(i % NUM_CORES, lines[i]);
      end
    end
    wait_quiet();
    errlog_clear();
    foreach (lines[i]) begin
      ways[i] = ecc_resident(lines[i], 1'b0, "clean");
      if (ways[i] < 0) continue;
      double_plant(lines[i], ways[i], i, words[i]);
      reads_before[i] = mem_reads(lines[i]);
    end
    transactions_before = transaction_count();
    writes_before = u_mem.write_count;

    // Scrub until every failed word has left the array
    u_apb.write(ECC_SCRUB_INTERVAL, INTERVAL);
    u_apb.write(ECC_SCRUB_CTRL, 32'h1);
    start = tb_cycle;
    limit = 2 * SETS_PER_BANK * NUM_WAYS * INTERVAL + 2000;
    do begin
      ecc_wait_idle(256);
      remaining = 0;
      foreach (lines[i]) begin
        if (ways[i] >= 0 && ecc_word_failing(lines[i], ways[i], words[i])) remaining++;
      end
    end while (remaining > 0 && tb_cycle - start < limit);
    u_apb.write(ECC_SCRUB_CTRL, 32'h0);
    $display("scrubber: %0d of %0d failed words left after %0d cycles", remaining, LINES,
             tb_cycle - start);
    tb_check(remaining == 0, $sformatf(
             "%0d double-bit errors in clean lines still in the array after %0d cycles of scrub",
             remaining, tb_cycle - start));
    tb_check(transaction_count() == transactions_before, "an L1 sent a request during the scrub");
    tb_check(u_mem.write_count == writes_before, "the scrubber wrote clean lines to memory");

    // Each error was decoded by the scrubber and logged as a clean double-bit error
    errlog_expect_count(ECC_ERR_UNCORRECTABLE, LINES, LINES, "scrubber");
    reg_read(ECC_ERR_INFO, info);
    reg_read(ECC_ERR_ADDR, address);
    tb_check(info[2:0] == 3'(CLASS_DOUBLE_CLEAN) && info[5:4] == 2'(ARRAY_DATA), $sformatf(
             "scrubber: ERR_INFO %08h, class 1 in the data array expected", info));
    known_line = 1'b0;
    foreach (lines[i]) if (address[31:6] == lines[i][31:6]) known_line = 1'b1;
    tb_check(known_line, $sformatf("scrubber: ERR_ADDR %08h is none of the failed lines",
                                   address));
    ecc_expect_nothing_lost("scrubber");

    // Refetched into the same way, and an L1 copy is left alone
    foreach (lines[i]) begin
      if (ways[i] < 0) continue;
      what = $sformatf("line %08h way %0d word %0d, %0s", lines[i], ways[i], words[i],
                       holder[i] >= 0 ? "shared by an L1" : "held by no L1");
      if (!l2_lookup(lines[i], entry, found_way)) begin
        tb_error($sformatf("%s: the scrub took the line out of the L2", what));
        continue;
      end
      tb_check(found_way == ways[i] && !entry.dirty, $sformatf(
               "%s: after the scrub the line is in way %0d, %0s", what, found_way,
               entry.dirty ? "dirty" : "clean"));
      tb_check(mem_reads(lines[i]) == reads_before[i] + 1, $sformatf(
               "%s: %0d memory reads of the line during the scrub, one expected", what,
               mem_reads(lines[i]) - reads_before[i]));
      if (holder[i] >= 0) begin
        tb_check(l1_state(holder[i], lines[i]) == L1_SC, $sformatf(
                 "%s: core %0d holds it in %s after the refetch", what, holder[i],
                 state_name(l1_state(holder[i], lines[i]))));
      end
    end
    reg_read(ECC_IRQ_STATUS, info);
    tb_check(info[2:0] == 3'b000, $sformatf("scrubber: IRQ_STATUS %08h, no error bit expected",
                                            info));

    // Demand reads return the latest value with OKAY and find no error
    errlog_clear();
    foreach (lines[i]) begin
      if (ways[i] < 0) continue;
      reader = (i + 1) % NUM_CORES;
      what = $sformatf("line %08h after the scrub", lines[i]);
      ecc_load(reader, lines[i], what);
      ecc_read_nosnoop((i + 2) % NUM_CORES, lines[i] + 8 * words[i], 8'd0, 3'd3, what);
    end
    wait_quiet();
    reg_read(ECC_ERR_UNCORRECTABLE, count);
    tb_check(count == 0, $sformatf("reads after the scrub found %0d uncorrectable errors", count));
    check_l2_contents("after the scrub");
  endtask
