// Whole-word WriteBack and WriteClean into a clean, failed line that a snoop is holding

  line_addr_t busy_write_line;
  bit busy_write_watch = 1'b0;
  longint unsigned busy_write_aw_cycle;
  longint unsigned busy_write_ar_cycle;

  always @(posedge clk) begin
    if (rst_n && busy_write_watch) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (ace_awvalid[c] && ace_awready[c] && addr_line(ace_awaddr[c]) == busy_write_line &&
            ace_awsnoop[c] inside {AWSNOOP_WRITE_BACK, AWSNOOP_WRITE_CLEAN}) begin
          busy_write_aw_cycle = tb_cycle;
        end
      end
      if (mem_arvalid && mem_arready && addr_line(mem_araddr) == busy_write_line) begin
        busy_write_ar_cycle = tb_cycle;
      end
    end
  end

  task automatic test_refetch_busy_write();
    localparam int unsigned ROUNDS = 12;
    localparam int unsigned KINDS = 4;
    addr_t line;
    int way;
    int found_way;
    int unsigned word;
    int unsigned kind;
    int writer;
    int reader;
    int unsigned reads_before;
    int unsigned writes_before;
    longint unsigned start;
    logic [WORDS_PER_LINE-1:0] words;
    line_strb_t strobes;
    line_data_t stored;
    line_data_t memory_before;
    line_data_t expected;
    logic [3:0] snoop_kind;
    fl2_tb_req busy_req;
    fl2_tb_req write_req;
    fl2_tb_req read_req;
    tag_entry_t entry;
    string what;

    @(posedge clk);
    ecc_start();
    set_snoop_delay(-1, 40, 60);
    set_early_decisions(-1, 0);

    for (int round = 0; round < ROUNDS; round++) begin
      kind = round % KINDS;
      writer = round % NUM_CORES;
      reader = (round + 1) % NUM_CORES;
      line = set_line(round, 36 + round / NUM_BANKS, 32'h3_7000 + round);

      // The writer takes the line unique from memory, so the L2 copy is clean
      l1_upgrade(writer, line);
      wait_quiet();
      way = ecc_resident(line, 1'b0, "clean");
      if (way < 0) continue;
      tb_check(l1_state(writer, line) == L1_UC, $sformatf(
               "round %0d: core %0d holds %08h in %s, UC expected", round, writer, line,
               state_name(l1_state(writer, line))));
      errlog_clear();
      double_plant(line, way, round, word);

      // Whole words that skip the failed one, stored silently in the writer's unique copy
      do begin
        words = WORDS_PER_LINE'(random_range(0, (1 << WORDS_PER_LINE) - 1));
        words[word] = 1'b0;
      end while (words == '0);
      strobes = '0;
      for (int i = 0; i < WORDS_PER_LINE; i++) begin
        if (words[i]) strobes |= line_strb_t'(8'hFF) << (8 * i);
      end
      memory_before = u_mem.read_line(addr_line(line));
      stored = random_line();
      expected = merge_bytes(memory_before, stored, strobes);
      l1_store(writer, line, stored, strobes);

      case (kind)
        0: what = "WriteBack meets a ReadShared snoop";
        1: what = "WriteClean meets a ReadShared snoop";
        2: what = "WriteBack meets the CleanInvalid snoop of a ReadUnique";
        default: what = "WriteClean meets a CleanShared snoop";
      endcase
      what = $sformatf("round %0d: %s, clean line %08h way %0d word %0d failed, words %b written",
                       round, what, line, way, word, words);
      $display("%s", what);
      reads_before = mem_reads(line);
      writes_before = mem_writes(line);
      busy_write_line = addr_line(line);
      busy_write_aw_cycle = 0;
      busy_write_ar_cycle = 0;
      busy_write_watch = 1'b1;

      // Another core's request holds the line while its snoop waits for the writer
      case (kind)
        0, 1: begin
          busy_req = l1_request(reader, REQ_LOAD, line);
          snoop_kind = ACSNOOP_READ_SHARED;
        end
        2: begin
          busy_req = l1_request(reader, REQ_UPGRADE, line);
          snoop_kind = ACSNOOP_CLEAN_INVALID;
        end
        default: begin
          busy_req = l1_request(reader, REQ_CLEAN_SHARED, line);
          snoop_kind = ACSNOOP_CLEAN_SHARED;
        end
      endcase
      start = tb_cycle;
      while (!snoop_waiting(writer, addr_line(line), snoop_kind) && tb_cycle - start < 2000) begin
        @(posedge clk);
      end
      tb_check(snoop_waiting(writer, addr_line(line), snoop_kind), $sformatf(
               "%s: core %0d got no %s snoop", what, writer, snoop_name(snoop_kind)));

      // The write is sent before the CR, so its data travels with it. Its B may still come
      // before the CR, and the writer then answers from its new state.
      write_req = l1_request(writer, kind % 2 == 0 ? REQ_EVICT : REQ_CLEAN, line);
      write_req.back_strb = strobes;
      start = tb_cycle;
      while (busy_write_aw_cycle == 0 && tb_cycle - start < 2000) @(posedge clk);
      tb_check(busy_write_aw_cycle != 0, $sformatf("%s: the write was never taken", what));
      if (!busy_req.done && snoop_waiting(writer, addr_line(line), snoop_kind)) begin
        scenario_hit($sformatf("kind %0d: write taken while the line was held", kind));
      end else begin
        tb_error($sformatf("%s: the snoop was answered before the write was taken", what));
      end

      ecc_expect_okay(busy_req, {what, ", request of core ", $sformatf("%0d", reader)});
      ecc_expect_okay(write_req, {what, ", write"});
      wait_quiet();
      busy_write_watch = 1'b0;

      // Exactly one memory read, the refetch, issued after the write was taken
      tb_check(mem_reads(line) == reads_before + 1, $sformatf(
               "%s: %0d memory reads of the line, one refetch expected", what,
               mem_reads(line) - reads_before));
      if (busy_write_ar_cycle > busy_write_aw_cycle) begin
        scenario_hit($sformatf("kind %0d: refetch after the write was taken", kind));
      end else begin
        tb_error($sformatf("%s: no memory read of the line after the write was taken (cycle %0d)",
                           what, busy_write_aw_cycle));
      end

      // The write leaves the line L2-dirty unless the CleanShared sent it to memory. Which of
      // the two comes first in the serial order is free, so both outcomes are accepted.
      if (!l2_lookup(line, entry, found_way)) begin
        tb_error($sformatf("%s: the line left the L2", what));
      end else begin
        tb_check(ecc_word_syndrome(ecc_read_data(line, found_way), word) == '0, $sformatf(
                 "%s: word %0d still fails in way %0d", what, word, found_way));
        if (u_mem.read_line(addr_line(line)) != expected) begin
          tb_check(entry.dirty, $sformatf("%s: the line is clean in the L2 but memory is stale",
                                          what));
        end
      end
      if (kind == 3) begin
        tb_check(mem_writes(line) <= writes_before + 1, $sformatf(
                 "%s: %0d memory writes of the line, at most one expected", what,
                 mem_writes(line) - writes_before));
        if (u_mem.read_line(addr_line(line)) == expected) scenario_hit("CleanShared wrote the merged line");
      end else begin
        tb_check(mem_writes(line) == writes_before, $sformatf(
                 "%s: the line was written to memory", what));
      end

      // Logged once as a clean failure, without an interrupt
      errlog_expect(CLASS_DOUBLE_CLEAN, ARRAY_DATA, line, way, 1'b1, what);
      errlog_expect_count(ECC_ERR_UNCORRECTABLE, 1, 1, what);
      reg_expect(ECC_IRQ_STATUS, 32'h0, 32'h7, {what, ", IRQ_STATUS"});
      ecc_expect_nothing_lost(what);

      // Written words and memory's failed word, read by a core without a copy
      if (l1_state(reader, line) inside {L1_UC, L1_SC}) l1_drop(reader, line);
      if (l1_state(reader, line) inside {L1_UD, L1_SD}) l1_evict(reader, line);
      read_req = l1_request(reader, REQ_READ_NOSNOOP, line);
      read_req.len = 8'd3;
      read_req.size = 3'd4;
      read_req.burst = BURST_INCR;
      ecc_expect_okay(read_req, {what, ", ReadNoSnoop afterwards"});
      tb_check(read_req.result == expected, $sformatf(
               "%s: ReadNoSnoop afterwards returned %0128h, %0128h expected", what,
               read_req.result, expected));
      wait_quiet();
      errlog_clear();
    end

    for (int k = 0; k < KINDS; k++) begin
      scenario_require($sformatf("kind %0d: write taken while the line was held", k), 1);
      scenario_require($sformatf("kind %0d: refetch after the write was taken", k), 1);
    end
    $display("the CleanShared wrote the merged line to memory in %0d rounds",
             scenario_count("CleanShared wrote the merged line"));
    check_l2_contents("after the last round");
  endtask
