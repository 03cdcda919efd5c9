// Clean lines with a double-bit error met by a retirement walk and by set/way maintenance

  task automatic test_clean_double_walk();
    localparam int unsigned WAY = 5;
    localparam int unsigned MAINT_WAY = 2;
    addr_t lines[NUM_BANKS];
    int holder[NUM_BANKS];
    int unsigned words[NUM_BANKS];
    int unsigned writes_before[NUM_BANKS];
    addr_t dirty_line;
    addr_t kept_line;
    addr_t dropped_line;
    int kept_holder;
    int dropped_holder;
    int unsigned kept_word;
    int unsigned dropped_word;
    int unsigned dirty_writes;
    int unsigned kept_writes;
    int unsigned kept_reads;
    int unsigned dropped_writes;
    int way;
    int found_way;
    bit placed;
    logic [31:0] status;
    tag_entry_t entry;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(1);

    // One clean line per bank in the way, every other one shared by an L1, and a good
    // L2-dirty line that the walk must write
    placed = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      lines[b] = set_line(b, 24 + b, 32'h3_5000 + b);
      holder[b] = (b % 2 == 0) ? (b + 1) % NUM_CORES : -1;
      ecc_place(b % NUM_CORES, lines[b], WAY, 1'b0);
      if (holder[b] >= 0) directed_load(holder[b], lines[b]);
    end
    dirty_line = set_line(0, 31, 32'h3_5100);
    ecc_place(0, dirty_line, WAY, 1'b1);
    wait_quiet();
    if (ecc_resident(dirty_line, 1'b1, "L2-dirty") != WAY) placed = 1'b0;
    foreach (lines[b]) if (ecc_resident(lines[b], 1'b0, "clean") != WAY) placed = 1'b0;
    if (!placed) begin
      tb_error($sformatf("setup: lines not placed in way %0d", WAY));
      return;
    end
    errlog_clear();
    u_apb.write(ECC_IRQ_ENABLE, 32'h42);
    foreach (lines[b]) begin
      double_plant(lines[b], WAY, b, words[b]);
      writes_before[b] = mem_writes(lines[b]);
    end
    dirty_writes = mem_writes(dirty_line);

    // The walk drops the clean lines unwritten and reports no loss
    what = $sformatf("retire way %0d", WAY);
    u_apb.write(ECC_RETIRE_STATUS, 32'hE);
    u_apb.write(ECC_RETIRE, WAY);
    retire_wait(what, status);
    tb_check(status[1] && !status[2] && !status[3], $sformatf(
             "%s: RETIRE_STATUS %08h, done without error expected", what, status));
    reg_expect(ECC_RETIRED, 32'(way_bit(WAY)), '1, {what, ", RETIRED"});
    wait_quiet();
    foreach (lines[b]) begin
      if (l2_lookup(lines[b], entry, found_way)) begin
        tb_error($sformatf("%s: clean line %08h still in way %0d", what, lines[b], found_way));
      end
      tb_check(mem_writes(lines[b]) == writes_before[b], $sformatf(
               "%s: clean line %08h was written to memory", what, lines[b]));
      if (holder[b] >= 0) begin
        tb_check(l1_state(holder[b], lines[b]) == L1_I, $sformatf(
                 "%s: core %0d still holds line %08h", what, holder[b], lines[b]));
      end
    end
    tb_check(mem_writes(dirty_line) == dirty_writes + 1, $sformatf(
             "%s: the L2-dirty line was written %0d times, once expected", what,
             mem_writes(dirty_line) - dirty_writes));
    ecc_expect_nothing_lost(what);
    errlog_expect_count(ECC_ERR_UNCORRECTABLE, 0, 0, what);
    irq_expect(6, 1'b1, {what, ", retirement done"});
    foreach (lines[b]) ecc_load((b + 1) % NUM_CORES, lines[b], {what, ", ReadShared afterwards"});
    u_apb.write(ECC_RETIRE_STATUS, 32'hE);
    u_apb.write(ECC_RECOMMISSION, WAY);
    reg_expect(ECC_RETIRED, 32'h0, '1, {what, ", RETIRED after recommissioning"});
    u_apb.write(ECC_IRQ_ENABLE, 32'h0);
    errlog_clear();

    // Set/way clean keeps the line, set/way clean and invalidate drops it
    kept_line = set_line(1, 40, 32'h3_5200);
    dropped_line = set_line(2, 41, 32'h3_5201);
    kept_holder = 1 % NUM_CORES;
    dropped_holder = 0;
    ecc_place(0, kept_line, MAINT_WAY, 1'b0);
    ecc_place(1 % NUM_CORES, dropped_line, MAINT_WAY, 1'b0);
    directed_load(kept_holder, kept_line);
    directed_load(dropped_holder, dropped_line);
    wait_quiet();
    if (ecc_resident(kept_line, 1'b0, "clean") != MAINT_WAY ||
        ecc_resident(dropped_line, 1'b0, "clean") != MAINT_WAY) begin
      tb_error($sformatf("setup: lines not placed in way %0d", MAINT_WAY));
      return;
    end
    double_plant(kept_line, MAINT_WAY, 0, kept_word);
    double_plant(dropped_line, MAINT_WAY, 1, dropped_word);
    kept_writes = mem_writes(kept_line);
    dropped_writes = mem_writes(dropped_line);

    what = $sformatf("set/way clean of line %08h word %0d", kept_line, kept_word);
    ecc_maint_setway(2'd1, kept_line, MAINT_WAY, what, status);
    tb_check(status[1] && !status[2] && !status[3], $sformatf(
             "%s: MAINT_STATUS %08h, done without error expected", what, status));
    tb_check(l2_lookup(kept_line, entry, found_way) && !entry.dirty, $sformatf(
             "%s: the line did not stay valid and clean", what));
    tb_check(mem_writes(kept_line) == kept_writes, $sformatf(
             "%s: the clean line was written to memory", what));
    ecc_expect_nothing_lost(what);
    errlog_expect_count(ECC_ERR_UNCORRECTABLE, 0, 0, what);

    // The line kept its failed word, so the next read refetches it
    kept_reads = mem_reads(kept_line);
    ecc_load((kept_holder + 1) % NUM_CORES, kept_line, {what, ", ReadShared afterwards"});
    if (ecc_word_failing(kept_line, MAINT_WAY, kept_word)) begin
      tb_error($sformatf("%s: the failed word is still in the array after a read", what));
    end else if (l2_lookup(kept_line, entry, found_way) && found_way == MAINT_WAY) begin
      tb_check(mem_reads(kept_line) > kept_reads, $sformatf(
               "%s: the failed word was replaced without a memory read", what));
    end

    what = $sformatf("set/way clean and invalidate of line %08h word %0d", dropped_line,
                     dropped_word);
    ecc_maint_setway(2'd3, dropped_line, MAINT_WAY, what, status);
    tb_check(status[1] && !status[2] && !status[3], $sformatf(
             "%s: MAINT_STATUS %08h, done without error expected", what, status));
    if (l2_lookup(dropped_line, entry, found_way)) begin
      tb_error($sformatf("%s: the line is still in way %0d", what, found_way));
    end
    tb_check(mem_writes(dropped_line) == dropped_writes, $sformatf(
             "%s: the clean line was written to memory", what));
    tb_check(l1_state(dropped_holder, dropped_line) == L1_I, $sformatf(
             "%s: core %0d still holds the line", what, dropped_holder));
    ecc_expect_nothing_lost(what);
    ecc_load((dropped_holder + 1) % NUM_CORES, dropped_line, {what, ", ReadShared afterwards"});
    errlog_clear();
  endtask
