// Double-bit data error in an L2-dirty line read by a core

  // Two bits of one word: two data bits, a data and a check bit, or two check bits
  task automatic double_plant(input addr_t addr, input int way, input int unsigned pattern,
                              output int unsigned word);
    int unsigned picks[$];
    @(negedge clk);
    word = random_range(0, WORDS_PER_LINE - 1);
    case (pattern % 3)
      0: begin
        ecc_pick(WORD_W, 2, picks);
        ecc_flip_data(addr, way, word, picks[0]);
        ecc_flip_data(addr, way, word, picks[1]);
      end
      1: begin
        ecc_flip_data(addr, way, word, random_range(0, WORD_W - 1));
        ecc_flip_data(addr, way, word, random_range(WORD_W, ECC_WORD_CODE_W - 1));
      end
      default: begin
        ecc_pick(WORD_CHECK_W, 2, picks);
        ecc_flip_data(addr, way, word, WORD_W + picks[0]);
        ecc_flip_data(addr, way, word, WORD_W + picks[1]);
      end
    endcase
    tb_check(ecc_word_class(ecc_word_syndrome(ecc_read_data(addr, way), word)) == ECC_DOUBLE,
             $sformatf("back door: word %0d of %08h does not hold a double-bit error", word,
                       addr));
  endtask

  // The failed word keeps exactly the bits it had, so nothing re-encoded it
  function automatic void double_expect_kept(addr_t addr, int way, int unsigned word,
                                             logic [ECC_WORD_CODE_W-1:0] kept, string what);
    fl2_sram_backdoor_pkg::bd_row_t row;
    logic [ECC_WORD_CODE_W-1:0] now;
    row = ecc_read_data(addr, way);
    now = {row[LINE_W+WORD_CHECK_W*word+:WORD_CHECK_W], row[WORD_W*word+:WORD_W]};
    tb_check(now == kept, $sformatf("%s: word %0d changed from %018h to %018h", what, word,
                                      kept, now));
  endfunction

  function automatic logic [ECC_WORD_CODE_W-1:0] double_word(addr_t addr, int way,
                                                             int unsigned word);
    fl2_sram_backdoor_pkg::bd_row_t row;
    row = ecc_read_data(addr, way);
    return {row[LINE_W+WORD_CHECK_W*word+:WORD_CHECK_W], row[WORD_W*word+:WORD_W]};
  endfunction

  task automatic test_ecc_double_dirty();
    localparam int unsigned ROUNDS = 6;
    addr_t line;
    int way;
    int found_way;
    int unsigned word;
    int writer;
    int reader;
    int unsigned reads_before;
    int unsigned writes_before;
    logic [ECC_WORD_CODE_W-1:0] bad;
    tag_entry_t entry;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(1);
    set_shapes(-1, 50, 12);
    foreach (l1[c]) l1[c].snoop_data_pct = 0;

    for (int round = 0; round < ROUNDS; round++) begin
      writer = round % NUM_CORES;
      reader = (writer + 1) % NUM_CORES;
      line = set_line(round, 40 + round / NUM_BANKS, 32'h2_4000 + round);
      u_apb.write(ECC_IRQ_ENABLE, (round % 2 == 0) ? 32'h2 : 32'h0);

      // L2-dirty and held by no core: only the L2 has the latest data
      l1_store(writer, line, random_line(), '1);
      l1_evict(writer, line);
      wait_quiet();
      way = ecc_resident(line, 1'b1, "L2-dirty");
      if (way < 0) continue;
      errlog_clear();
      double_plant(line, way, round, word);
      bad = double_word(line, way, word);
      what = $sformatf("round %0d: L2-dirty line %08h way %0d word %0d", round, line, way,
                       word);
      $display("%s", what);
      reads_before = mem_reads(line);
      writes_before = mem_writes(line);

      // Every beat fails, for a full-line read and for a read of the failed word alone
      set_allow_errors(1'b1);
      ecc_expect_slverr(l1_request(reader, REQ_LOAD, line), {what, ", ReadShared"});
      errlog_expect(CLASS_DOUBLE_DIRTY, ARRAY_DATA, line, way, 1'b1, what);
      errlog_expect_count(ECC_ERR_UNCORRECTABLE, 1, 1, what);
      irq_expect(IRQ_UNCORRECTABLE, 1'b1, what);
      irq_expect(IRQ_CORRECTED, 1'b0, what);
      begin
        fl2_tb_req req;
        req = l1_request(writer, REQ_READ_NOSNOOP, line + 8 * word);
        req.len = 8'd0;
        req.size = 3'd3;
        ecc_expect_slverr(req, {what, ", ReadNoSnoop of the word"});
      end

      // Later reads fail too, and the line stays in place with its error
      ecc_expect_slverr(l1_request((reader + 1) % NUM_CORES, REQ_LOAD, line),
                        {what, ", second ReadShared"});
      ecc_expect_slverr(l1_request(reader, REQ_STORE, line, random_line(), '1),
                        {what, ", ReadUnique"});
      wait_quiet();
      set_allow_errors(1'b0);
      tb_check(l2_lookup(line, entry, found_way) && found_way == way && entry.dirty, $sformatf(
               "%s: the line did not stay valid and dirty in way %0d", what, way));
      double_expect_kept(line, way, word, bad, what);
      tb_check(mem_reads(line) == reads_before, $sformatf(
               "%s: the line was read from memory, whose copy is stale", what));
      tb_check(mem_writes(line) == writes_before, $sformatf(
               "%s: the failed line was written to memory", what));
      for (int c = 0; c < NUM_CORES; c++) begin
        tb_check(l1_state(c, line) == L1_I, $sformatf("%s: core %0d holds the line in %s", what,
                                                      c, state_name(l1_state(c, line))));
      end
      errlog_expect_count(ECC_ERR_UNCORRECTABLE, 1, 4, {what, ", after every read"});
    end

    // The failed lines cannot be cleaned out, so a reset ends the test and memory holds
    // the latest values again
    u_apb.write(ECC_IRQ_ENABLE, 32'h0);
    apply_reset(4);
    wait_quiet();
  endtask
