// Refetch of a clean line racing requests of other cores to the same line

  // Cycle of the last beat of the latest memory read of each line
  line_addr_t race_read_line[logic [MEM_ID_W-1:0]];
  longint unsigned race_read_end[line_addr_t];

  always @(posedge clk) begin
    if (rst_n && mem_arvalid && mem_arready) race_read_line[mem_arid] = addr_line(mem_araddr);
    if (rst_n && mem_rvalid && mem_rready && mem_rlast && race_read_line.exists(mem_rid)) begin
      race_read_end[race_read_line[mem_rid]] = tb_cycle;
    end
  end

  task automatic test_refetch_race();
    localparam int unsigned ROUNDS = 15;
    localparam int unsigned KINDS = 5;
    localparam int unsigned INTERVAL = 16;
    addr_t line;
    int way;
    int found_way;
    int unsigned word;
    int unsigned kind;
    int reader;
    int other;
    int unsigned reads_before;
    int unsigned writes_before;
    longint unsigned met_before;
    bit overlapped;
    longint unsigned start;
    longint unsigned write_taken;
    fl2_tb_req reqs[$];
    fl2_tb_req req;
    tag_entry_t entry;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(1);
    set_shapes(-1, 40, 12);
    foreach (l1[c]) l1[c].snoop_data_pct = 0;

    for (int round = 0; round < ROUNDS; round++) begin
      kind = round % KINDS;
      reader = round % NUM_CORES;
      other = (round + 1) % NUM_CORES;
      line = set_line(round, 20 + round / NUM_BANKS, 32'h3_3000 + round);

      // Kinds: 0 reads only, 1 ReadUnique, 2 CleanUnique from a sharer, 3 WriteBack from
      // an L1 that wrote the line after a ReadUnique, so the L2 copy stayed clean, and 4
      // the same WriteBack sent once the scrubber's refetch is on the memory port
      case (kind)
        0, 1: ecc_clean_unheld(other, line);
        2: directed_load(other, line);
        default: l1_store_word(other, line + 8 * random_range(0, WORDS_PER_LINE - 1), {
          $urandom, $urandom});
      endcase
      wait_quiet();
      way = ecc_resident(line, 1'b0, "clean");
      if (way < 0) continue;
      errlog_clear();
      double_plant(line, way, round, word);
      reads_before = mem_reads(line);
      writes_before = mem_writes(line);
      met_before = shadow.events.exists("snoop met own WriteBack or WriteClean") ?
          shadow.events["snoop met own WriteBack or WriteClean"] : 0;
      reqs.delete();

      case (kind)
        0: begin
          what = "reads merging";
          for (int c = 0; c < NUM_CORES && c < 3; c++) begin
            if (c % 2 == 0) begin
              reqs.push_back(l1_request(c, REQ_LOAD, line));
            end else begin
              req = l1_request(c, REQ_READ_NOSNOOP, line);
              req.len = 8'd3;
              req.size = 3'd4;
              reqs.push_back(req);
            end
          end
        end
        1: begin
          what = "ReadShared against ReadUnique";
          reqs.push_back(l1_request(reader, REQ_LOAD, line));
          wait_cycles(random_range(0, 3));
          reqs.push_back(l1_request(other, REQ_STORE, line, random_line(), '1));
        end
        2: begin
          what = "ReadShared against CleanUnique";
          reqs.push_back(l1_request(reader, REQ_LOAD, line));
          wait_cycles(random_range(0, 3));
          reqs.push_back(l1_request(other, REQ_UPGRADE, line));
        end
        3: begin
          what = "ReadShared against WriteBack";
          reqs.push_back(l1_request(reader, REQ_LOAD, line));
          wait_cycles(random_range(0, 4));
          reqs.push_back(l1_request(other, REQ_EVICT, line));
        end
        default: begin
          what = "scrubber refetch against WriteBack and ReadShared";
          u_apb.write(ECC_SCRUB_INTERVAL, INTERVAL);
          u_apb.write(ECC_SCRUB_CTRL, 32'h1);
          start = tb_cycle;
          while (mem_reads(line) == reads_before &&
                 tb_cycle - start < SETS_PER_BANK * NUM_WAYS * INTERVAL + 1000) begin
            @(posedge clk);
          end
          tb_check(mem_reads(line) > reads_before, $sformatf(
                   "round %0d: the scrubber did not refetch line %08h", round, line));

          // The cores were idle through the wait, which the watchdog must not count
          foreach (l1[c]) l1[c].progress();
          reqs.push_back(l1_request(other, REQ_EVICT, line));
          reqs.push_back(l1_request(reader, REQ_LOAD, line));
          u_apb.write(ECC_SCRUB_CTRL, 32'h0);
        end
      endcase
      what = $sformatf("round %0d: %s, clean line %08h way %0d word %0d", round, what, line,
                       way, word);
      $display("%s", what);

      // The race must happen: every request taken before the first one finished
      while (!reqs[0].accepted && !reqs[0].done) @(posedge clk);
      write_taken = tb_cycle;
      ecc_overlap(reqs, what, overlapped);
      directed_wait_all(reqs, 10000, what);
      foreach (reqs[i]) tb_check(!reqs[i].error, $sformatf("%s: request %0d answered SLVERR",
                                                           what, i));
      if (overlapped) scenario_hit($sformatf("kind %0d raced", kind));
      else $display("%s: one request finished before the other was taken", what);
      wait_quiet();

      // Refetched from memory where the L2 copy had to be read, and never written
      $display("%s: %0d memory reads of the line", what, mem_reads(line) - reads_before);
      if (kind != 3) begin
        tb_check(mem_reads(line) == reads_before + 1, $sformatf(
                 "%s: %0d memory reads of the line, one refetch expected", what,
                 mem_reads(line) - reads_before));
      end else if (shadow.events.exists("snoop met own WriteBack or WriteClean") &&
                   shadow.events["snoop met own WriteBack or WriteClean"] > met_before) begin
        scenario_hit("snoop met the WriteBack racing a refetch");
      end
      if (kind == 4 && race_read_end.exists(addr_line(line)) &&
          write_taken < race_read_end[addr_line(line)]) begin
        scenario_hit("WriteBack taken while the refetch read was in flight");
      end
      tb_check(mem_writes(line) == writes_before, $sformatf("%s: the line was written to memory",
                                                            what));
      ecc_expect_nothing_lost(what);
      if (l2_lookup(line, entry, found_way)) begin
        tb_check(ecc_word_syndrome(ecc_read_data(line, found_way), word) == '0 ||
                 found_way != way, $sformatf("%s: the failed word is still in the array", what));
      end

      // Logged once, without an interrupt
      errlog_expect_count(ECC_ERR_UNCORRECTABLE, kind == 3 ? 0 : 1, 1, what);
      reg_expect(ECC_IRQ_STATUS, 32'h0, 32'h7, {what, ", IRQ_STATUS"});

      // A later reader sees the last write
      ecc_load((other + 1) % NUM_CORES, line, {what, ", ReadShared afterwards"});
      wait_quiet();
      errlog_clear();
    end

    for (int k = 0; k < KINDS; k++) scenario_require($sformatf("kind %0d raced", k), 1);
    $display("a snoop met the racing WriteBack in %0d rounds",
             scenario_count("snoop met the WriteBack racing a refetch"));
    scenario_require("WriteBack taken while the refetch read was in flight", 1);
  endtask
