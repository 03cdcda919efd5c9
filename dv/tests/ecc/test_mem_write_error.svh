// AXI write errors on write-backs and the lost-line list

  // Evicts victim from way by a miss of core confined to that way
  task automatic ecc_evict(input int core, input addr_t victim, input int way,
                           input int unsigned tag, input string what);
    addr_t filler;
    filler = make_addr(addr_bank(victim), addr_set(victim), tag);
    ecc_one_way(core, way);
    directed_load(core, filler);
    l1_drop(core, filler);
    wait_quiet();
    commit_all_ways();
    if (ecc_resident(filler, 1'b0, {what, ", filler"}) != way) begin
      tb_error($sformatf("%s: the filler %08h did not land in way %0d", what, filler, way));
    end
  endtask

  // The same eviction with a ReadShared of the victim from another core in flight. A read
  // taken before the loss hits the good copy, and one taken after it must fail, so OKAY
  // with stale memory data is never allowed.
  task automatic ecc_evict_racing(input int core, input addr_t victim, input int way,
                                  input int unsigned tag, input int reader, input bit must_fail,
                                  input string what);
    addr_t filler;
    fl2_tb_req fill;
    fl2_tb_req read;
    filler = make_addr(addr_bank(victim), addr_set(victim), tag);
    ecc_one_way(core, way);
    set_allow_errors(1'b1);
    fill = l1_request(core, REQ_LOAD, filler);
    wait_cycles(random_range(0, 6));
    read = l1_request(reader, REQ_LOAD, victim);
    l1_wait_accepted(read);
    tb_check(!fill.done, $sformatf("%s: the ReadShared of the victim came after the eviction",
                                   what));
    directed_wait(fill, 10000, {what, ", filler"});
    directed_wait(read, 10000, {what, ", racing ReadShared"});
    tb_check(!fill.error, $sformatf("%s: the filler was answered SLVERR", what));
    if (must_fail) tb_check(read.error, $sformatf("%s: racing ReadShared answered OKAY", what));
    $display("%s: racing ReadShared answered %0s", what, read.error ? "SLVERR" : "OKAY");
    wait_quiet();
    set_allow_errors(1'b0);
    l1_drop(core, filler);
    l1_drop(reader, victim);
    commit_all_ways();
  endtask

  task automatic test_mem_write_error();
    localparam int unsigned ROUNDS = 4;
    localparam int unsigned WAY = 1;
    addr_t line;
    int core;
    int way;
    int found_way;
    int unsigned writes_before;
    tag_entry_t entry;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(1);

    for (int round = 0; round < ROUNDS; round++) begin
      core = round % NUM_CORES;
      line = set_line(round, 48 + round / NUM_BANKS, 32'h2_A000 + round);
      what = $sformatf("round %0d: line %08h", round, line);
      u_apb.write(ECC_IRQ_ENABLE, (round % 2 == 0) ? 32'h2 : 32'h0);
      ecc_place(core, line, WAY, 1'b1);
      wait_quiet();
      way = ecc_resident(line, 1'b1, "L2-dirty");
      if (way != WAY) tb_error($sformatf("%s: placed in way %0d, not %0d", what, way, WAY));
      if (way < 0) continue;
      errlog_clear();

      // The eviction writes the line and memory refuses it
      u_mem.add_write_error_line(addr_line(line));
      writes_before = mem_writes(line);
      if (round < ROUNDS / 2) begin
        ecc_evict(core, line, way, 32'h2_A100 + round, what);
      end else begin
        what = {what, ", read racing the eviction"};
        ecc_evict_racing(core, line, way, 32'h2_A100 + round, (core + 1) % NUM_CORES, 1'b0,
                         what);
      end
      tb_check(mem_writes(line) == writes_before + 1, $sformatf(
               "%s: %0d memory writes of the line, one expected", what,
               mem_writes(line) - writes_before));
      tb_check(u_mem.line_lost(addr_line(line)), $sformatf("%s: memory did not refuse the write",
                                                           what));
      tb_check(!l2_lookup(line, entry, found_way), $sformatf("%s: the line is still in way %0d",
                                                             what, found_way));
      errlog_expect(CLASS_MEMORY_WRITE, ARRAY_MEMORY, line, -1, 1'b1, what);
      irq_expect(IRQ_UNCORRECTABLE, 1'b1, what);
      lost_expect(line, 1'b1, what);

      // Reads are refused until software clears the entry, then memory's copy is the value
      set_allow_errors(1'b1);
      ecc_expect_slverr(l1_request((core + 1) % NUM_CORES, REQ_LOAD, line),
                        {what, ", ReadShared of the lost line"});
      ecc_expect_slverr(l1_request(core, REQ_STORE, line, random_line(), '1),
                        {what, ", ReadUnique of the lost line"});
      wait_quiet();
      set_allow_errors(1'b0);
      u_mem.clear_error_lines();
      lost_clear(line, what);
      ecc_load((core + 1) % NUM_CORES, line, {what, ", ReadShared after LOST_CLEAR"});
    end
    u_apb.write(ECC_IRQ_ENABLE, 32'h0);
    errlog_clear();
  endtask
