// Refetch of a clean line whose memory read fails

  task automatic test_refetch_mem_error();
    localparam int unsigned ROUNDS = 6;
    addr_t line;
    int way;
    int holder;
    int reader;
    int unsigned word;
    int unsigned reads_before;
    int unsigned writes_before;
    longint unsigned errors_before;
    fl2_tb_req req;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(1);
    foreach (l1[c]) l1[c].snoop_data_pct = 0;

    for (int round = 0; round < ROUNDS; round++) begin
      line = set_line(round, 17 + round / NUM_BANKS, 32'h3_2000 + round);
      holder = (round % 2 == 0) ? -1 : round % NUM_CORES;
      reader = (round + 1) % NUM_CORES;
      if (holder >= 0) directed_load(holder, line);
      else ecc_clean_unheld(round % NUM_CORES, line);
      wait_quiet();
      way = ecc_resident(line, 1'b0, "clean");
      if (way < 0) continue;
      errlog_clear();
      u_apb.write(ECC_IRQ_ENABLE, (round % 2 == 0) ? 32'h2 : 32'h0);
      double_plant(line, way, round, word);
      u_mem.add_read_error_line(addr_line(line));
      reads_before = mem_reads(line);
      writes_before = mem_writes(line);
      errors_before = u_mem.read_error_count;

      // ReadShared, ReadNoSnoop of the failed word, and ReadUnique
      set_allow_errors(1'b1);
      case (round % 3)
        0: req = l1_request(reader, REQ_LOAD, line);
        1: begin
          req = l1_request(reader, REQ_READ_NOSNOOP, line + 8 * word);
          req.len = 8'd0;
          req.size = 3'd3;
        end
        default: req = l1_request(reader, REQ_STORE, line, random_line(), '1);
      endcase
      what = $sformatf("round %0d: clean line %08h way %0d word %0d, %0s, memory read fails",
                       round, line, way, word, holder >= 0 ? "shared by an L1" : "held by no L1");
      $display("%s", what);
      ecc_expect_slverr(req, what);
      wait_quiet();
      set_allow_errors(1'b0);

      // The refetch went out and failed, and nothing was written or lost
      tb_check(mem_reads(line) > reads_before, $sformatf("%s: no refetch of the line", what));
      tb_check(u_mem.read_error_count > errors_before, $sformatf(
               "%s: memory answered no read with an error", what));
      tb_check(mem_writes(line) == writes_before, $sformatf("%s: the line was written to memory",
                                                            what));
      lost_expect(line, 1'b0, what);
      errlog_expect(CLASS_DOUBLE_CLEAN, ARRAY_DATA, line, way, 1'b1, what);
      errlog_expect_count(ECC_ERR_UNCORRECTABLE, 2, 2, what);
      irq_expect(IRQ_UNCORRECTABLE, 1'b1, what);
      irq_expect(IRQ_FATAL, 1'b0, what);

      // Memory recovers and every read returns the line
      u_mem.clear_error_lines();
      ecc_load(reader, line, {what, ", ReadShared once memory recovers"});
      ecc_read_nosnoop((reader + 1) % NUM_CORES, line + 8 * word, 8'd0, 3'd3,
                       {what, ", once memory recovers"});
      wait_quiet();
      tb_check(!ecc_word_failing(line, way, word), $sformatf(
               "%s: the failed word is still in the array after a good read", what));
    end
    u_apb.write(ECC_IRQ_ENABLE, 32'h0);
    errlog_clear();
  endtask
