// Double-bit error in the tag entry of a line that only the L2 holds dirty

  task automatic tag_double_expect(input fl2_tb_req req, input bit slverr, input string what);
    directed_wait(req, 10000, what);
    if (slverr && !req.error) tb_error($sformatf("%s: answered OKAY, SLVERR expected", what));
    if (!slverr && req.error) tb_error($sformatf("%s: answered SLVERR, OKAY expected", what));
  endtask

  task automatic test_tag_double_dirty();
    localparam int unsigned ROUNDS = 4;
    addr_t line_a;
    addr_t line_b;
    addr_t line_c;
    addr_t line_d;
    addr_t line_e;
    int way_a;
    int writer;
    int reader;
    int unsigned bits[2];
    int unsigned tag_bits[$];
    logic [TAG_CODE_W-1:0] code;
    logic [31:0] status;
    longint unsigned start;
    tag_entry_t entry;
    int found_way;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(0);

    for (int round = 0; round < ROUNDS; round++) begin
      line_a = set_line(round, 50 + round / NUM_BANKS, 32'hD000 + round);
      line_b = set_line(round, 50 + round / NUM_BANKS, 32'hD100 + round);
      line_c = set_line(round, 50 + round / NUM_BANKS, 32'hD200 + round);
      line_d = set_line(round, 50 + round / NUM_BANKS, 32'hD300 + round);
      line_e = set_line(round, 51 + round / NUM_BANKS, 32'hD400 + round);
      writer = round % NUM_CORES;
      reader = (writer + 1) % NUM_CORES;

      // A is L2-dirty with no holder, B clean and shared by the reader, C L2-dirty, E in
      // another set
      l1_store(writer, line_a, random_line(), '1);
      l1_evict(writer, line_a);
      directed_load(reader, line_b);
      l1_store(writer, line_c, random_line(), '1);
      l1_evict(writer, line_c);
      directed_load(writer, line_e);
      wait_quiet();
      way_a = ecc_resident(line_a, 1'b1, "A");
      void'(ecc_resident(line_b, 1'b0, "B"));
      void'(ecc_resident(line_c, 1'b1, "C"));
      if (way_a < 0) continue;

      // Pairs: two tag bits, valid and dirty, a tag bit and a check bit, two check bits
      ecc_pick(TAG_W, 2, tag_bits);
      case (round % 4)
        0: bits = '{ECC_TAG_LSB + tag_bits[0], ECC_TAG_LSB + tag_bits[1]};
        1: bits = '{ECC_VALID_BIT, ECC_DIRTY_BIT};
        2: bits = '{ECC_TAG_LSB + tag_bits[0], TAG_ENTRY_W + random_range(0, TAG_CHECK_W - 1)};
        default: bits = '{TAG_ENTRY_W, TAG_ENTRY_W + 1 + random_range(0, TAG_CHECK_W - 2)};
      endcase
      what = $sformatf("round %0d: A %08h way %0d with %s and %s flipped", round, line_a, way_a,
                       ecc_bit_name(bits[0]), ecc_bit_name(bits[1]));
      $display("%s", what);
      @(negedge clk);
      ecc_flip_tag(line_a, way_a, bits[0]);
      ecc_flip_tag(line_a, way_a, bits[1]);
      code = ecc_tag_code(line_a, way_a);
      tb_check(ecc_tag_class(ecc_tag_syndrome(code)) == ECC_DOUBLE, $sformatf(
               "%s: back door did not leave an uncorrectable entry", what));

      // The set is now failed. Misses answer SLVERR, never the stale memory copy of A with
      // OKAY, and hits in the other ways are served. Odd rounds find the error with a hit.
      set_allow_errors(1'b1);
      if (round % 2 == 1) begin
        tag_double_expect(l1_request(writer, REQ_LOAD, line_c), 1'b0,
                          {what, ", ReadShared of C first"});
      end
      tag_double_expect(l1_request(reader, REQ_LOAD, line_a), 1'b1, {what, ", ReadShared of A"});
      tag_double_expect(l1_request(writer, REQ_READ_NOSNOOP, line_a), 1'b1,
                        {what, ", ReadNoSnoop of A"});
      tag_double_expect(l1_request(writer, REQ_LOAD, line_d), 1'b1, {what, ", ReadShared of D"});
      tag_double_expect(l1_request(reader, REQ_WRITE_NOSNOOP, line_d, random_line(), '1), 1'b1,
                        {what, ", WriteNoSnoop of D"});
      tag_double_expect(l1_request(writer, REQ_CLEAN_SHARED, line_a), 1'b1,
                        {what, ", CleanShared of A"});
      tag_double_expect(l1_request(reader, REQ_CLEAN_INVALID, line_d), 1'b1,
                        {what, ", CleanInvalid of D"});
      tag_double_expect(l1_request(writer, REQ_LOAD, line_b), 1'b0, {what, ", ReadShared of B"});
      tag_double_expect(l1_request(writer, REQ_STORE, line_b, random_line(), '1), 1'b0,
                        {what, ", store to B"});
      if (round % 2 == 0) begin
        tag_double_expect(l1_request(reader, REQ_LOAD, line_c), 1'b0,
                          {what, ", ReadShared of C"});
      end
      tag_double_expect(l1_request(reader, REQ_LOAD, line_e), 1'b0,
                        {what, ", ReadShared of E in another set"});
      tag_double_expect(l1_request((reader + 1) % NUM_CORES, REQ_LOAD, line_a), 1'b1,
                        {what, ", second ReadShared of A"});
      wait_quiet();
      set_allow_errors(1'b0);
      tb_check(!l2_lookup(line_a, entry, found_way), $sformatf(
               "%s: A allocated again in way %0d", what, found_way));
      tb_check(!l2_lookup(line_d, entry, found_way), $sformatf(
               "%s: D allocated in way %0d of the failed set", what, found_way));
      tb_check(l1_state(reader, line_a) == L1_I, $sformatf("%s: the reader holds A in %s", what,
                                                          state_name(l1_state(reader, line_a))));

      // A reset clears the failure. The dirty data of A is lost, so the shadow memory
      // takes the memory value again.
      apply_reset(4);
      start = tb_cycle;
      do begin
        reg_read(OFFSET_STATUS, status);
        if (tb_cycle - start > 4 * INIT_LIMIT) begin
          tb_error($sformatf("%s: STATUS.init_done low %0d cycles after reset", what,
                             tb_cycle - start));
          break;
        end
      end while (!status[0]);
      ecc_load(reader, line_a, {what, ", ReadShared of A after reset"});
      ecc_load(writer, line_d, {what, ", ReadShared of D after reset"});
      wait_quiet();
    end
  endtask
