// Partial WriteNoSnoop onto a word with a double-bit error, in L2-dirty and clean lines

  task automatic test_partial_write_ecc();
    localparam int unsigned ROUNDS = 8;
    addr_t line;
    int way;
    int found_way;
    int unsigned word;
    int unsigned offset;
    int writer;
    int other;
    bit dirty;
    int unsigned reads_before;
    logic [ECC_WORD_CODE_W-1:0] bad;
    line_data_t data;
    line_strb_t strb;
    fl2_tb_req req;
    tag_entry_t entry;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(1);
    foreach (l1[c]) l1[c].snoop_data_pct = 0;

    for (int round = 0; round < ROUNDS; round++) begin
      dirty = round % 2 == 0;
      writer = round % NUM_CORES;
      other = (writer + 1) % NUM_CORES;
      line = set_line(round, 44 + round / NUM_BANKS, 32'h2_5000 + round);

      if (dirty) begin
        l1_store(writer, line, random_line(), '1);
        l1_evict(writer, line);
      end else begin
        directed_load(writer, line);
        l1_drop(writer, line);
      end
      wait_quiet();
      way = ecc_resident(line, dirty, dirty ? "L2-dirty" : "clean");
      if (way < 0) continue;
      errlog_clear();
      double_plant(line, way, round / 2, word);
      bad = double_word(line, way, word);

      // Four bytes inside the failed word, from a core that does not hold the line
      offset = 8 * word + 4 * random_range(0, 1);
      data = random_line();
      strb = line_strb_t'(4'hF) << offset;
      what = $sformatf("round %0d: %s line %08h way %0d word %0d, 4-byte WriteNoSnoop at +%0d",
                       round, dirty ? "L2-dirty" : "clean", line, way, word, offset);
      $display("%s", what);
      reads_before = mem_reads(line);
      req = l1_request(other, REQ_WRITE_NOSNOOP, line + offset, data, strb);
      req.len = 8'd0;
      req.size = 3'd2;

      if (dirty) begin
        // Refused, nothing re-encoded, and the line keeps failing
        set_allow_errors(1'b1);
        ecc_expect_slverr(req, what);
        wait_quiet();
        double_expect_kept(line, way, word, bad, what);
        ecc_expect_slverr(l1_request(writer, REQ_LOAD, line), {what, ", later ReadShared"});
        set_allow_errors(1'b0);
        tb_check(l2_lookup(line, entry, found_way) && entry.dirty, $sformatf(
                 "%s: the line did not stay valid and dirty", what));
        tb_check(mem_reads(line) == reads_before, $sformatf(
                 "%s: the line was read from memory, whose copy is stale", what));
        errlog_expect(CLASS_DOUBLE_DIRTY, ARRAY_DATA, line, way, 1'b1, what);
        irq_expect(IRQ_UNCORRECTABLE, 1'b1, what);
      end else begin
        // Refetched, then merged, so every read sees memory's line with the new bytes
        ecc_expect_okay(req, what);
        tb_check(mem_reads(line) > reads_before, $sformatf(
                 "%s: the line was not refetched from memory before the merge", what));
        ecc_load(writer, line, {what, ", ReadShared after the write"});
        ecc_read_nosnoop(other, line + 8 * word, 8'd0, 3'd3, what);
        wait_quiet();
        tb_check(l2_lookup(line, entry, found_way), $sformatf("%s: the line left the L2", what));
        if (found_way >= 0) begin
          tb_check(ecc_word_syndrome(ecc_read_data(line, found_way), word) == '0, $sformatf(
                   "%s: word %0d still fails after the refetch", what, word));
        end
        errlog_expect(CLASS_DOUBLE_CLEAN, ARRAY_DATA, line, way, 1'b1, what);
      end
    end

    // The failed dirty lines cannot be cleaned out, so a reset ends the test
    apply_reset(4);
    wait_quiet();
  endtask
