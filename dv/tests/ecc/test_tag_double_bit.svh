// Log and fatal interrupt of a double-bit tag error

  task automatic test_tag_double_bit();
    localparam int unsigned ROUNDS = 4;
    addr_t line;
    addr_t other_line;
    int way;
    int unsigned tag_bits[$];
    logic [31:0] status;
    logic [31:0] address;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(0);

    for (int round = 0; round < ROUNDS; round++) begin
      line = set_line(round, 54 + round / NUM_BANKS, 32'h2_6000 + round);
      other_line = set_line(round, 54 + round / NUM_BANKS, 32'h2_6100 + round);
      u_apb.write(ECC_IRQ_ENABLE, (round % 2 == 0) ? 32'h4 : 32'h0);
      directed_load(round % NUM_CORES, line);
      l1_drop(round % NUM_CORES, line);
      wait_quiet();
      way = ecc_resident(line, 1'b0, "clean");
      if (way < 0) continue;
      errlog_clear();

      ecc_pick(TAG_W, 2, tag_bits);
      @(negedge clk);
      ecc_flip_tag(line, way, ECC_TAG_LSB + tag_bits[0]);
      ecc_flip_tag(line, way, (round % 2 == 0) ? ECC_TAG_LSB + tag_bits[1] :
                   TAG_ENTRY_W + random_range(0, TAG_CHECK_W - 1));
      tb_check(ecc_tag_class(ecc_tag_syndrome(ecc_tag_code(line, way))) == ECC_DOUBLE,
               "back door did not leave an uncorrectable tag entry");
      what = $sformatf("round %0d: tag entry of %08h, way %0d", round, line, way);
      $display("%s", what);

      // A miss in the set finds the entry and is refused
      set_allow_errors(1'b1);
      ecc_expect_slverr(l1_request((round + 1) % NUM_CORES, REQ_LOAD, other_line),
                        {what, ", ReadShared of another line in the set"});
      wait_quiet();
      set_allow_errors(1'b0);
      errlog_expect(CLASS_TAG_DOUBLE, ARRAY_TAG, line, way, 1'b0, what);
      reg_read(ECC_ERR_ADDR, address);
      tb_check(address == 32'h0, $sformatf("%s: ERR_ADDR %08h, zero expected", what, address));
      errlog_expect_count(ECC_ERR_UNCORRECTABLE, 1, 2, what);
      irq_expect(IRQ_FATAL, 1'b1, what);
      irq_expect(IRQ_CORRECTED, 1'b0, what);
      u_apb.write(ECC_IRQ_STATUS, 32'h4);
      irq_expect(IRQ_FATAL, 1'b0, {what, ", after clearing"});

      // Only a reset brings the set back
      apply_reset(4);
      wait_quiet();
      reg_read(ECC_ERR_STATUS, status);
      tb_check(status == 32'h0, $sformatf("%s: ERR_STATUS %08h after reset", what, status));
    end
  endtask
