// Single-bit errors in data rows of resident clean and L2-dirty lines

  task automatic test_ecc_single_data();
    localparam int unsigned LINES = 16;
    addr_t lines[LINES];
    int ways[LINES];
    int unsigned kinds[LINES];
    int unsigned first_word[LINES];
    int unsigned words[$];
    int unsigned code_bit;
    int unsigned flipped;
    int unsigned remaining;
    int owner;
    int reader;
    int other;
    fl2_sram_backdoor_pkg::bd_row_t row;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(1);
    set_shapes(-1, 50, 12);

    // Clean owners answer snoops without data, so reads take the L2 copy
    foreach (l1[c]) l1[c].snoop_data_pct = 0;

    // Kinds: 0 clean and not held, 1 clean and shared, 2 L2-dirty after a WriteBack,
    // 3 L2-dirty after a WriteClean with the writer still owner
    for (int i = 0; i < LINES; i++) begin
      lines[i] = set_line(i, 20 + i / NUM_BANKS, 32'hE000 + i);
      kinds[i] = i % 4;
      owner = i % NUM_CORES;
      case (kinds[i])
        0: begin
          directed_load(owner, lines[i]);
          l1_drop(owner, lines[i]);
        end
        1: directed_load(owner, lines[i]);
        2: begin
          l1_store(owner, lines[i], random_line(), '1);
          l1_evict(owner, lines[i]);
        end
        default: begin
          l1_store(owner, lines[i], random_line(), '1);
          l1_clean(owner, lines[i]);
        end
      endcase
    end
    wait_quiet();
    foreach (lines[i]) begin
      ways[i] = ecc_resident(lines[i], kinds[i] >= 2, $sformatf("kind %0d", kinds[i]));
    end

    // One bit in each of two to eight words, a data bit in the first
    @(negedge clk);
    flipped = 0;
    foreach (lines[i]) begin
      if (ways[i] < 0) continue;
      ecc_pick(WORDS_PER_LINE, 2 + i % 7, words);
      first_word[i] = words[0];
      foreach (words[k]) begin
        code_bit = random_range(0, ((k == 0) ? WORD_W : ECC_WORD_CODE_W) - 1);
        ecc_flip_data(lines[i], ways[i], words[k], code_bit);
        flipped++;
      end
      row = ecc_read_data(lines[i], ways[i]);
      foreach (words[k]) begin
        tb_check(ecc_word_class(ecc_word_syndrome(row, words[k])) == ECC_SINGLE, $sformatf(
                 "back door: word %0d of line %08h does not hold a single-bit error", words[k],
                 lines[i]));
      end
    end
    $display("%0d single-bit errors placed in %0d lines", flipped, LINES);

    // Every read of every shape returns the latest value with OKAY
    foreach (lines[i]) begin
      if (ways[i] < 0) continue;
      owner = i % NUM_CORES;
      reader = (owner + 1) % NUM_CORES;
      other = (owner + 2) % NUM_CORES;
      what = $sformatf("line %08h kind %0d", lines[i], kinds[i]);
      ecc_load(reader, lines[i], what);
      ecc_read_nosnoop(other, lines[i], 8'd3, 3'd4, what);
      ecc_read_nosnoop(other, lines[i] + 8 * first_word[i], 8'd0, 3'd3, what);
      ecc_load(other, lines[i], what);

      // A dirty line is written to memory through the same correction
      if (kinds[i] == 2) begin
        l1_clean_shared(reader, lines[i]);
        wait_quiet();
        tb_check(u_mem.read_line(addr_line(lines[i])) == shadow.value[addr_line(lines[i])],
                 $sformatf("%s: memory after CleanShared differs from the latest value", what));
      end

      // A line read for ownership passes its data through the correction too
      if (kinds[i] == 0) begin
        l1_drop(reader, lines[i]);
        l1_drop(other, lines[i]);
        ecc_expect_okay(l1_request(reader, REQ_STORE, lines[i], random_line(),
                                   line_strb_t'(8'hFF) << (8 * first_word[i])),
                        $sformatf("%s: core %0d store", what, reader));
        l1_evict(reader, lines[i]);
      end
    end
    wait_quiet();

    // Writing the corrected line back is planned, so this is only reported
    remaining = 0;
    foreach (lines[i]) begin
      if (ways[i] < 0 || kinds[i] == 0) continue;
      row = ecc_read_data(lines[i], ways[i]);
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        if (ecc_word_syndrome(row, w) != '0) remaining++;
      end
    end
    $display("%0d flipped words still hold their error after the reads", remaining);
  endtask
