// Double-bit errors in one data word of clean lines, which must be refetched

  task automatic test_ecc_double_clean_data();
    localparam int unsigned LINES = 12;
    addr_t lines[LINES];
    int ways[LINES];
    int unsigned bad_word[LINES];
    int unsigned picks[$];
    int unsigned kind;
    int owner;
    int reader;
    int other;
    int unsigned reads_before;
    int found_way;
    tag_entry_t entry;
    fl2_sram_backdoor_pkg::bd_row_t row;
    fl2_tb_req req;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(1);
    set_shapes(-1, 50, 12);
    foreach (l1[c]) l1[c].snoop_data_pct = 0;

    // Kinds: 0 clean and not held, 1 clean and shared, 2 written, written back and cleaned
    for (int i = 0; i < LINES; i++) begin
      lines[i] = set_line(i, 30 + i / NUM_BANKS, 32'hF000 + i);
      owner = i % NUM_CORES;
      case (i % 3)
        0: begin
          directed_load(owner, lines[i]);
          l1_drop(owner, lines[i]);
        end
        1: directed_load(owner, lines[i]);
        default: begin
          l1_store(owner, lines[i], random_line(), '1);
          l1_evict(owner, lines[i]);
          l1_clean_shared((owner + 1) % NUM_CORES, lines[i]);
        end
      endcase
    end
    wait_quiet();
    foreach (lines[i]) ways[i] = ecc_resident(lines[i], 1'b0, $sformatf("kind %0d", i % 3));

    // Two data bits, a data and a check bit, or two check bits of one word
    @(negedge clk);
    foreach (lines[i]) begin
      if (ways[i] < 0) continue;
      bad_word[i] = random_range(0, WORDS_PER_LINE - 1);
      case ((i / 3) % 3)
        0: begin
          ecc_pick(WORD_W, 2, picks);
          ecc_flip_data(lines[i], ways[i], bad_word[i], picks[0]);
          ecc_flip_data(lines[i], ways[i], bad_word[i], picks[1]);
        end
        1: begin
          ecc_flip_data(lines[i], ways[i], bad_word[i], random_range(0, WORD_W - 1));
          ecc_flip_data(lines[i], ways[i], bad_word[i], random_range(WORD_W, ECC_WORD_CODE_W - 1));
        end
        default: begin
          ecc_pick(WORD_CHECK_W, 2, picks);
          ecc_flip_data(lines[i], ways[i], bad_word[i], WORD_W + picks[0]);
          ecc_flip_data(lines[i], ways[i], bad_word[i], WORD_W + picks[1]);
        end
      endcase
      row = ecc_read_data(lines[i], ways[i]);
      tb_check(ecc_word_class(ecc_word_syndrome(row, bad_word[i])) == ECC_DOUBLE, $sformatf(
               "back door: word %0d of line %08h does not hold a double-bit error",
               bad_word[i], lines[i]));
    end

    // The first read refetches the line and every read returns it with OKAY
    foreach (lines[i]) begin
      if (ways[i] < 0) continue;
      kind = i % 3;
      owner = i % NUM_CORES;
      reader = (owner + 1) % NUM_CORES;
      other = (owner + 2) % NUM_CORES;
      what = $sformatf("line %08h kind %0d word %0d", lines[i], kind, bad_word[i]);
      errlog_clear();
      reads_before = mem_reads(lines[i]);
      req = l1_request(reader, REQ_LOAD, lines[i]);
      ecc_expect_okay(req, $sformatf("%s: core %0d ReadShared", what, reader));
      tb_check(req.error || req.result == shadow.value[addr_line(lines[i])], $sformatf(
               "%s: ReadShared returned data other than the latest value", what));
      tb_check(mem_reads(lines[i]) > reads_before, $sformatf(
               "%s: no memory read of the line, so it was not refetched", what));
      ecc_read_nosnoop(other, lines[i] + 8 * bad_word[i], 8'd0, 3'd3, what);
      ecc_load(other, lines[i], what);

      // Logged, and the refetched copy replaced the failed one
      wait_quiet();
      errlog_expect(CLASS_DOUBLE_CLEAN, ARRAY_DATA, lines[i], ways[i], 1'b1, what);
      errlog_expect_count(ECC_ERR_UNCORRECTABLE, 1, 1, what);
      tb_check(l2_lookup(lines[i], entry, found_way), $sformatf("%s: the line left the L2", what));
      if (found_way >= 0) begin
        tb_check(ecc_word_syndrome(ecc_read_data(lines[i], found_way), bad_word[i]) == '0,
                 $sformatf("%s: the failed word is still in the array after the refetch", what));
      end
    end
  endtask
