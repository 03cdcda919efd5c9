// Corrected single-bit errors, their write-back, log, counters and interrupt

  // One single-bit error in the tag entry or in one data word of a resident line
  task automatic correct_plant(input addr_t addr, input int way, input bit in_tag,
                               output int unsigned word, output int unsigned code_bit);
    @(negedge clk);
    if (in_tag) begin
      word = 0;
      code_bit = random_range(0, TAG_CODE_W - 1);
      ecc_flip_tag(addr, way, code_bit);
      tb_check(ecc_tag_class(ecc_tag_syndrome(ecc_tag_code(addr, way))) == ECC_SINGLE,
               $sformatf("back door: tag entry of %08h does not hold a single-bit error", addr));
    end else begin
      word = random_range(0, WORDS_PER_LINE - 1);
      code_bit = random_range(0, ECC_WORD_CODE_W - 1);
      ecc_flip_data(addr, way, word, code_bit);
      tb_check(ecc_word_class(ecc_word_syndrome(ecc_read_data(addr, way), word)) == ECC_SINGLE,
               $sformatf("back door: word %0d of %08h does not hold a single-bit error", word,
                         addr));
    end
  endtask

  // The corrected copy is back in the array once the line has been quiet for a while
  task automatic correct_expect_fixed(input addr_t addr, input int way, input bit in_tag,
                                      input int unsigned word, input string what);
    wait_quiet();
    wait_cycles(64);
    if (in_tag) begin
      tb_check(ecc_tag_syndrome(ecc_tag_code(addr, way)) == '0, $sformatf(
               "%s: tag entry still holds its error, the corrected row was not written back",
               what));
    end else begin
      tb_check(ecc_word_syndrome(ecc_read_data(addr, way), word) == '0, $sformatf(
               "%s: word %0d still holds its error, the corrected line was not written back",
               what, word));
    end
  endtask

  task automatic test_ecc_correct_log();
    localparam int unsigned ROUNDS = 8;
    addr_t line;
    addr_t second;
    int way;
    int second_way;
    int unsigned word;
    int unsigned second_word;
    int unsigned code_bit;
    int owner;
    int reader;
    bit in_tag;
    bit dirty;
    logic [31:0] value;
    logic [31:0] first_info;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(0);
    foreach (l1[c]) l1[c].snoop_data_pct = 0;

    // Rounds alternate tag and data errors, clean and L2-dirty lines, interrupt on and off
    for (int round = 0; round < ROUNDS; round++) begin
      in_tag = round % 2 == 1;
      dirty = (round / 2) % 2 == 1;
      owner = round % NUM_CORES;
      reader = (owner + 1) % NUM_CORES;
      line = set_line(round, 12 + round / NUM_BANKS, 32'h1_2000 + round);
      second = set_line(round + 1, 13 + round / NUM_BANKS, 32'h1_3000 + round);
      u_apb.write(ECC_IRQ_ENABLE, (round % 4 < 2) ? 32'h1 : 32'h0);

      if (dirty) begin
        l1_store(owner, line, random_line(), '1);
        l1_evict(owner, line);
      end else begin
        directed_load(owner, line);
        l1_drop(owner, line);
      end
      directed_load(owner, second);
      l1_drop(owner, second);
      wait_quiet();
      way = ecc_resident(line, dirty, "first");
      second_way = ecc_resident(second, 1'b0, "second");
      if (way < 0 || second_way < 0) continue;

      errlog_clear();
      reg_expect(ECC_ERR_STATUS, 32'h0, 32'h3, "log after clearing");
      irq_expect(IRQ_CORRECTED, 1'b0, "before the error");

      // First error: corrected data, then the log holds it in full
      correct_plant(line, way, in_tag, word, code_bit);
      what = $sformatf("round %0d: %s line %08h way %0d %s bit %0d", round,
                       dirty ? "L2-dirty" : "clean", line, way,
                       in_tag ? "tag" : $sformatf("word %0d", word), code_bit);
      $display("%s", what);
      ecc_load(reader, line, what);
      correct_expect_fixed(line, way, in_tag, word, what);
      errlog_expect(CLASS_CORRECTED, in_tag ? ARRAY_TAG : ARRAY_DATA, line, way, 1'b1, what);
      errlog_expect_count(ECC_ERR_CORRECTED, 1, 2, what);
      errlog_expect_count(ECC_ERR_UNCORRECTABLE, 0, 0, what);
      reg_expect(ECC_ERR_STATUS, 32'h1, 32'h3, {what, ", one error"});
      irq_expect(IRQ_CORRECTED, 1'b1, what);
      irq_expect(IRQ_UNCORRECTABLE, 1'b0, what);
      reg_read(ECC_ERR_INFO, first_info);

      // Second error while valid: overflow set, first error kept
      correct_plant(second, second_way, !in_tag, second_word, code_bit);
      ecc_load(owner, second, {what, ", second line"});
      correct_expect_fixed(second, second_way, !in_tag, second_word, {what, ", second line"});
      reg_expect(ECC_ERR_STATUS, 32'h3, 32'h3, {what, ", after a second error"});
      reg_expect(ECC_ERR_INFO, first_info, '1, {what, ", info after a second error"});
      errlog_expect(CLASS_CORRECTED, in_tag ? ARRAY_TAG : ARRAY_DATA, line, way, 1'b1,
                    {what, ", log after a second error"});
      errlog_expect_count(ECC_ERR_CORRECTED, 2, 4, {what, ", second line"});

      // W1C and counter clears
      u_apb.write(ECC_IRQ_STATUS, 32'h0);
      irq_expect(IRQ_CORRECTED, 1'b1, {what, ", IRQ_STATUS written with 0"});
      u_apb.write(ECC_IRQ_STATUS, 32'h1);
      irq_expect(IRQ_CORRECTED, 1'b0, {what, ", IRQ_STATUS bit 0 cleared"});
      u_apb.write(ECC_ERR_CORRECTED, 32'h1234);
      reg_expect(ECC_ERR_CORRECTED, 32'h0, '1, {what, ", counter after a write"});
      u_apb.write(ECC_ERR_STATUS, 32'h1);
      reg_read(ECC_ERR_STATUS, value);
      tb_check(value[0] == 1'b0, $sformatf("%s: ERR_STATUS %08h after clearing valid", what,
                                           value));

      // A rearmed log takes the next error in full
      u_apb.write(ECC_ERR_STATUS, 32'h2);
      correct_plant(second, second_way, in_tag, second_word, code_bit);
      ecc_load(reader, second, {what, ", third error"});
      correct_expect_fixed(second, second_way, in_tag, second_word, {what, ", third error"});
      errlog_expect(CLASS_CORRECTED, in_tag ? ARRAY_TAG : ARRAY_DATA, second, second_way, 1'b1,
                    {what, ", log rearmed"});
      reg_expect(ECC_ERR_STATUS, 32'h1, 32'h3, {what, ", rearmed"});
      irq_expect(IRQ_CORRECTED, 1'b1, {what, ", third error"});
    end
    u_apb.write(ECC_IRQ_ENABLE, 32'h0);
    errlog_clear();
  endtask
