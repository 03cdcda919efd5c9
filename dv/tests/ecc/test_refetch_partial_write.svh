// WriteBack and WriteClean with strobes inside a word, into a failed clean line, free or held

  line_addr_t partial_write_line;
  bit partial_write_watch = 1'b0;
  longint unsigned partial_write_aw_cycle;
  int unsigned partial_write_reads_after;

  always @(posedge clk) begin
    if (rst_n && partial_write_watch) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (ace_awvalid[c] && ace_awready[c] && addr_line(ace_awaddr[c]) == partial_write_line &&
            ace_awsnoop[c] inside {AWSNOOP_WRITE_BACK, AWSNOOP_WRITE_CLEAN}) begin
          partial_write_aw_cycle = tb_cycle;
        end
      end
      if (mem_arvalid && mem_arready && addr_line(mem_araddr) == partial_write_line &&
          partial_write_aw_cycle != 0) begin
        partial_write_reads_after++;
      end
    end
  end

  task automatic test_refetch_partial_write();
    localparam int unsigned KINDS = 6;
    localparam int unsigned ROUNDS = 2 * KINDS;
    addr_t line;
    int way;
    int found_way;
    int unsigned word;
    int unsigned partial;
    int unsigned kind;
    int writer;
    int reader;
    bit held;
    bit in_partial;
    int unsigned reads_before;
    int unsigned writes_before;
    longint unsigned start;
    logic [WORDS_PER_LINE-1:0] whole_words;
    logic [7:0] partial_bytes;
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] address;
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

    // Kinds 0 and 1 write a free line, 2 to 5 a line that another core's request holds
    for (int round = 0; round < ROUNDS; round++) begin
      kind = round % KINDS;
      held = kind >= 2;
      in_partial = (round / KINDS) % 2 == 0;
      writer = round % NUM_CORES;
      reader = (round + 1) % NUM_CORES;
      line = set_line(round, 52 + round / NUM_BANKS, 32'h3_9000 + round);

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

      // Some bytes of one word, perhaps with whole words besides. The failed word is the
      // partly written one or a word the write leaves alone.
      if (in_partial) begin
        partial = word;
      end else begin
        do partial = random_range(0, WORDS_PER_LINE - 1); while (partial == word);
      end
      whole_words = WORDS_PER_LINE'(random_range(0, (1 << WORDS_PER_LINE) - 1));
      whole_words[word] = 1'b0;
      whole_words[partial] = 1'b0;
      partial_bytes = 8'(random_range(1, 254));
      strobes = line_strb_t'(partial_bytes) << (8 * partial);
      for (int i = 0; i < WORDS_PER_LINE; i++) begin
        if (whole_words[i]) strobes |= line_strb_t'(8'hFF) << (8 * i);
      end

      // Stored silently in the writer's unique copy. The bytes the write leaves low must
      // come from memory.
      memory_before = u_mem.read_line(addr_line(line));
      stored = random_line();
      expected = merge_bytes(memory_before, stored, strobes);
      l1_store(writer, line, stored, strobes);
      tb_check(shadow.defined[addr_line(line)] == '1 && shadow.value[addr_line(line)] == expected,
               $sformatf("round %0d: shadow memory of %08h is not memory merged with the store",
                         round, line));

      case (kind)
        0: what = "WriteBack into a free line";
        1: what = "WriteClean into a free line";
        2: what = "WriteBack meets a ReadShared snoop";
        3: what = "WriteClean meets a ReadShared snoop";
        4: what = "WriteBack meets the CleanInvalid snoop of a ReadUnique";
        default: what = "WriteClean meets a CleanShared snoop";
      endcase
      what = $sformatf({"round %0d: %s, clean line %08h way %0d word %0d failed, ",
                        "bytes %02h of word %0d and words %b written"}, round, what, line, way,
                       word, partial_bytes, partial, whole_words);
      $display("%s", what);
      reads_before = mem_reads(line);
      writes_before = mem_writes(line);
      partial_write_line = addr_line(line);
      partial_write_aw_cycle = 0;
      partial_write_reads_after = 0;
      partial_write_watch = 1'b1;

      // Another core's request holds the line while its snoop waits for the writer
      busy_req = null;
      if (held) begin
        case (kind)
          2, 3: begin
            busy_req = l1_request(reader, REQ_LOAD, line);
            snoop_kind = ACSNOOP_READ_SHARED;
          end
          4: begin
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
      end

      // Nothing has found the failure before the write is sent
      reg_read(ECC_ERR_STATUS, status);
      if (status[0]) tb_error($sformatf("%s: ERR_STATUS %08h before the write was sent", what,
                                        status));

      // The write is sent before the CR, so its data travels with it
      write_req = l1_request(writer, kind % 2 == 0 ? REQ_EVICT : REQ_CLEAN, line);
      write_req.back_strb = strobes;
      start = tb_cycle;
      while (partial_write_aw_cycle == 0 && tb_cycle - start < 2000) @(posedge clk);
      tb_check(partial_write_aw_cycle != 0, $sformatf("%s: the write was never taken", what));
      if (held) begin
        if (!busy_req.done && snoop_waiting(writer, addr_line(line), snoop_kind)) begin
          scenario_hit($sformatf("kind %0d: write taken while the line was held", kind));
        end else begin
          tb_error($sformatf("%s: the snoop was answered before the write was taken", what));
        end
      end else if (!status[0] && reads_before == mem_reads(line)) begin
        scenario_hit($sformatf("kind %0d: write taken while the line was free", kind));
      end

      if (held) ecc_expect_okay(busy_req, $sformatf("%s, request of core %0d", what, reader));
      ecc_expect_okay(write_req, {what, ", write"});
      wait_quiet();
      partial_write_watch = 1'b0;

      // One memory read, the refetch, after the write was taken
      tb_check(mem_reads(line) == reads_before + 1, $sformatf(
               "%s: %0d memory reads of the line, one refetch expected", what,
               mem_reads(line) - reads_before));
      if (partial_write_reads_after > 0) begin
        scenario_hit($sformatf("kind %0d: refetch after the write was taken", kind));
      end else begin
        tb_error($sformatf("%s: no memory read of the line after the write was taken (cycle %0d)",
                           what, partial_write_aw_cycle));
      end

      // The refetched line with the write merged in. Only the CleanShared sends it to
      // memory, and which of the two comes first in the serial order is free.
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
      if (kind == 5) begin
        tb_check(mem_writes(line) <= writes_before + 1, $sformatf(
                 "%s: %0d memory writes of the line, at most one expected", what,
                 mem_writes(line) - writes_before));
      end else begin
        tb_check(mem_writes(line) == writes_before, $sformatf(
                 "%s: the line was written to memory", what));
      end

      // Every core reads the line from the L2. The L1 models check each beat against the
      // shadow memory, and the whole line is compared here as well.
      for (int c = 0; c < NUM_CORES; c++) begin
        if (l1_state(c, line) inside {L1_UD, L1_SD}) l1_evict(c, line);
        if (l1_state(c, line) != L1_I) l1_drop(c, line);
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        read_req = l1_request(c, REQ_LOAD, line);
        ecc_expect_okay(read_req, $sformatf("%s, core %0d ReadShared afterwards", what, c));
        tb_check(read_req.result == expected, $sformatf(
                 "%s: core %0d ReadShared afterwards returned %0128h, %0128h expected", what, c,
                 read_req.result, expected));
      end
      read_req = l1_request(writer, REQ_READ_NOSNOOP, line);
      read_req.len = 8'd3;
      read_req.size = 3'd4;
      read_req.burst = BURST_INCR;
      ecc_expect_okay(read_req, {what, ", ReadNoSnoop afterwards"});
      tb_check(read_req.result == expected, $sformatf(
               "%s: ReadNoSnoop afterwards returned %0128h, %0128h expected", what,
               read_req.result, expected));
      wait_quiet();

      // The planted failure was found and logged once, as a refetched clean line
      errlog_expect(CLASS_DOUBLE_CLEAN, ARRAY_DATA, line, way, 1'b1, what);
      errlog_expect_count(ECC_ERR_UNCORRECTABLE, 1, 1, what);
      reg_expect(ECC_IRQ_STATUS, 32'h0, 32'h7, {what, ", IRQ_STATUS"});
      ecc_expect_nothing_lost(what);
      reg_read(ECC_ERR_STATUS, status);
      reg_read(ECC_ERR_INFO, info);
      reg_read(ECC_ERR_ADDR, address);
      if (status[0] && info[2:0] == 3'(CLASS_DOUBLE_CLEAN) && info[5:4] == 2'(ARRAY_DATA) &&
          address == line_base(addr_line(line))) begin
        scenario_hit($sformatf("kind %0d: failure logged as a clean line", kind));
      end
      errlog_clear();
    end

    for (int k = 0; k < KINDS; k++) begin
      scenario_require($sformatf("kind %0d: write taken while the line was %s", k,
                                 k >= 2 ? "held" : "free"), 1);
      scenario_require($sformatf("kind %0d: refetch after the write was taken", k), 1);
      scenario_require($sformatf("kind %0d: failure logged as a clean line", k), 1);
    end
    check_l2_contents("after the last round");
  endtask
