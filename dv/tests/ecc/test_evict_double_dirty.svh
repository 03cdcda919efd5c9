// Double-bit data error in an L2-dirty line that is evicted or cleaned, and so lost

  task automatic test_evict_double_dirty();
    localparam int unsigned ROUNDS = 6;
    localparam int unsigned WAY = 3;
    addr_t line;
    int core;
    int way;
    int found_way;
    int unsigned word;
    int unsigned writes_before;
    tag_entry_t entry;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(1);

    for (int round = 0; round < ROUNDS; round++) begin
      core = round % NUM_CORES;
      line = set_line(round, 52 + round / NUM_BANKS, 32'h2_C000 + round);
      what = $sformatf("round %0d: line %08h", round, line);
      u_apb.write(ECC_IRQ_ENABLE, (round % 2 == 0) ? 32'h2 : 32'h0);
      ecc_place(core, line, WAY, 1'b1);
      wait_quiet();
      way = ecc_resident(line, 1'b1, "L2-dirty");
      if (way != WAY) tb_error($sformatf("%s: placed in way %0d, not %0d", what, way, WAY));
      if (way < 0) continue;
      errlog_clear();

      // The owner's newer copy replaces the failed one, so nothing is lost
      if (round % 3 == 2) begin
        l1_store(core, line, random_line(), '1);
        wait_quiet();
        double_plant(line, way, round, word);
        what = $sformatf("%s word %0d, owner holds it UniqueDirty", what, word);
        $display("%s", what);
        writes_before = mem_writes(line);
        ecc_evict(core, line, way, 32'h2_C100 + round, what);
        tb_check(mem_writes(line) == writes_before + 1, $sformatf(
                 "%s: %0d memory writes of the line, one expected", what,
                 mem_writes(line) - writes_before));
        tb_check(u_mem.read_line(addr_line(line)) == shadow.value[addr_line(line)], $sformatf(
                 "%s: memory does not hold the owner's data", what));
        lost_expect(line, 1'b0, what);
        ecc_load((core + 1) % NUM_CORES, line, {what, ", ReadShared after the eviction"});
        continue;
      end

      double_plant(line, way, round, word);
      what = $sformatf("%s word %0d", what, word);
      $display("%s", what);

      // An eviction or a CleanInvalid finds the error and must not write the line. The
      // CleanInvalid still completes normally, and memory's stale copy becomes the value.
      writes_before = mem_writes(line);
      if (round == 0) begin
        ecc_evict(core, line, way, 32'h2_C100 + round, what);
      end else if (round % 3 == 0) begin
        what = {what, ", read racing the eviction"};
        ecc_evict_racing(core, line, way, 32'h2_C100 + round, (core + 1) % NUM_CORES, 1'b1,
                         what);
      end else begin
        what = {what, ", CleanInvalid"};
        shadow.reload(addr_line(line), u_mem.read_line(addr_line(line)));
        ecc_expect_okay(l1_request((core + 1) % NUM_CORES, REQ_CLEAN_INVALID, line), what);
        wait_quiet();
      end
      tb_check(mem_writes(line) == writes_before, $sformatf(
               "%s: the failed line was written to memory", what));
      tb_check(!l2_lookup(line, entry, found_way), $sformatf("%s: the line is still in way %0d",
                                                             what, found_way));
      errlog_expect(CLASS_DOUBLE_DIRTY, ARRAY_DATA, line, way, 1'b1, what);
      irq_expect(IRQ_UNCORRECTABLE, 1'b1, what);
      lost_expect(line, 1'b1, what);

      set_allow_errors(1'b1);
      ecc_expect_slverr(l1_request((core + 1) % NUM_CORES, REQ_LOAD, line),
                        {what, ", ReadShared of the lost line"});
      begin
        fl2_tb_req req;
        req = l1_request(core, REQ_READ_NOSNOOP, line);
        ecc_expect_slverr(req, {what, ", ReadNoSnoop of the lost line"});
      end
      wait_quiet();
      set_allow_errors(1'b0);
      lost_clear(line, what);
      ecc_load((core + 1) % NUM_CORES, line, {what, ", ReadShared after LOST_CLEAR"});
    end
    u_apb.write(ECC_IRQ_ENABLE, 32'h0);
    errlog_clear();
  endtask
