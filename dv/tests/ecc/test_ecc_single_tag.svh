// Single-bit errors in tag entries of resident lines, in every field

  task automatic test_ecc_single_tag();
    localparam int unsigned ROUNDS = 28;
    addr_t line;
    addr_t neighbour;
    addr_t alias_line;
    addr_t phantom;
    int way;
    int neighbour_way;
    int empty_way;
    int found_way;
    int holder;
    int unsigned pattern;
    ecc_field_e field;
    int unsigned code_bit;
    int unsigned neighbour_bit;
    longint unsigned reads_before;
    logic [TAG_CODE_W-1:0] code;
    fl2_sram_backdoor_pkg::bd_row_t row;
    tag_entry_t entry;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(1);

    // Patterns: 0 L2-dirty and not held, 1 held UD by its owner, 2 shared by every core
    // but core 0, 3 L2-dirty and held UC by its owner. Core 0 reads and then writes it.
    // The neighbour tag differs in two bits, so no one-bit alias of the line is resident.
    for (int round = 0; round < ROUNDS; round++) begin
      pattern = round % 4;
      field = ecc_field_e'(round % ECC_FIELDS);
      line = set_line(round, 8 + round / NUM_BANKS, 32'hC000 + round);
      neighbour = set_line(round, 8 + round / NUM_BANKS, 32'h3C000 + round);
      holder = 1 + round % (NUM_CORES - 1);
      case (pattern)
        0: begin
          l1_store(holder, line, random_line(), '1);
          l1_evict(holder, line);
        end
        1: l1_store(holder, line, random_line(), '1);
        2: for (int c = 1; c < NUM_CORES; c++) directed_load(c, line);
        default: begin
          l1_store(holder, line, random_line(), '1);
          l1_clean(holder, line);
        end
      endcase
      directed_load(0, neighbour);
      l1_drop(0, neighbour);
      wait_quiet();
      way = ecc_resident(line, pattern inside {0, 3}, $sformatf("pattern %0d", pattern));
      neighbour_way = ecc_resident(neighbour, 1'b0, "neighbour");
      if (way < 0 || neighbour_way < 0) continue;

      // A holder flip clears the bit of a real holder, and an owner flip points elsewhere
      code_bit = ecc_field_bit(field, (field == ECC_HOLDERS) ? holder : random_range(0, 31));
      what = $sformatf("round %0d: line %08h pattern %0d %s flipped", round, line, pattern,
                       ecc_bit_name(code_bit));
      @(negedge clk);
      ecc_flip_tag(line, way, code_bit);
      if (round % 2 == 1) begin
        neighbour_bit = random_range(0, TAG_CODE_W - 1);
        ecc_flip_tag(neighbour, neighbour_way, neighbour_bit);
        what = {what, $sformatf(", neighbour %s flipped", ecc_bit_name(neighbour_bit))};
      end

      // The entry of an empty way flipped to valid holds tag 0, so the tag-0 line of the
      // set must still miss
      empty_way = -1;
      phantom = make_addr(addr_bank(line), addr_set(line), 0);
      if (field == ECC_VALID) begin
        row = ecc_read_tags(line);
        for (int w = 0; w < NUM_WAYS; w++) begin
          if (row[w*TAG_CODE_W+:TAG_CODE_W] == '0) begin
            empty_way = w;
            break;
          end
        end
        if (empty_way >= 0) begin
          ecc_flip_tag(line, empty_way, ECC_VALID_BIT);
          what = {what, $sformatf(", valid of empty way %0d flipped", empty_way)};
        end
      end
      $display("%s", what);

      // Lines that only match a broken entry miss and come from memory
      if (field == ECC_TAG) begin
        alias_line = line ^ (addr_t'(1) << (ADDR_W - TAG_W + (code_bit - ECC_TAG_LSB)));
        reads_before = u_mem.read_count;
        ecc_load(0, alias_line, {what, ", alias"});
        tb_check(u_mem.read_count == reads_before + 1, $sformatf(
                 "%s: alias %08h made %0d memory reads, one expected", what, alias_line,
                 u_mem.read_count - reads_before));
      end
      if (empty_way >= 0) begin
        reads_before = u_mem.read_count;
        ecc_load(0, phantom, {what, ", tag-0 line"});
        tb_check(u_mem.read_count == reads_before + 1, $sformatf(
                 "%s: tag-0 line %08h made %0d memory reads, one expected", what, phantom,
                 u_mem.read_count - reads_before));
      end

      // The line itself still hits, snooping its owner if it has one
      reads_before = u_mem.read_count;
      ecc_load(0, line, what);
      tb_check(u_mem.read_count == reads_before, $sformatf(
               "%s: read of a resident line went to memory", what));
      ecc_load(0, neighbour, {what, ", neighbour"});

      // A write by core 0 must invalidate every other holder
      ecc_expect_okay(l1_request(0, REQ_STORE, line, random_line(),
                                 line_strb_t'(8'hFF) << (8 * (round % WORDS_PER_LINE))),
                      {what, ", store by core 0"});
      wait_quiet();
      for (int c = 1; c < NUM_CORES; c++) begin
        tb_check(l1_state(c, line) == L1_I, $sformatf("%s: core %0d still holds it in %s",
                                                     what, c, state_name(l1_state(c, line))));
      end
      if (l2_lookup(line, entry, found_way)) begin
        tb_check(found_way == way, $sformatf("%s: line moved from way %0d to way %0d", what,
                                             way, found_way));
      end else begin
        tb_error($sformatf("%s: line no longer valid in the L2", what));
      end

      // Every entry of the row was written back corrected
      row = ecc_read_tags(line);
      for (int w = 0; w < NUM_WAYS; w++) begin
        code = row[w*TAG_CODE_W+:TAG_CODE_W];
        tb_check(ecc_tag_syndrome(code) == '0, $sformatf(
                 "%s: way %0d of the row still has syndrome %0h after the set was accessed",
                 what, w, ecc_tag_syndrome(code)));
      end
    end
  endtask
