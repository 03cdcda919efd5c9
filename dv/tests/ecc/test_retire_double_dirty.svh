// Double-bit data error in a dirty line found while its way is retired

  task automatic retire_wait(input string what, output logic [31:0] status);
    longint unsigned start;
    start = tb_cycle;
    do begin
      ecc_wait_idle(16);
      reg_read(ECC_RETIRE_STATUS, status);
      if (tb_cycle - start > 20000) begin
        tb_error($sformatf("%s: RETIRE_STATUS %08h, not done after 20000 cycles", what, status));
        return;
      end
    end while (status[2:1] == 2'b00);
  endtask

  task automatic test_retire_double_dirty();
    localparam int unsigned WAY = 5;
    addr_t bad_line;
    addr_t good_line;
    int way;
    int found_way;
    int unsigned word;
    int unsigned bad_writes;
    int unsigned good_writes;
    logic [31:0] status;
    tag_entry_t entry;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(1);

    // Two L2-dirty lines in the way, one of them with a failed word
    bad_line = set_line(0, 33, 32'h2_D000);
    good_line = set_line(NUM_BANKS - 1, 34, 32'h2_D001);
    ecc_place(0, bad_line, WAY, 1'b1);
    ecc_place(1, good_line, WAY, 1'b1);
    wait_quiet();
    way = ecc_resident(bad_line, 1'b1, "failed");
    if (way != WAY || ecc_resident(good_line, 1'b1, "good") != WAY) begin
      tb_error($sformatf("setup: lines not placed in way %0d", WAY));
      return;
    end
    errlog_clear();
    u_apb.write(ECC_IRQ_ENABLE, 32'h42);
    double_plant(bad_line, way, 0, word);
    what = $sformatf("retire way %0d, line %08h word %0d", WAY, bad_line, word);
    $display("%s", what);
    bad_writes = mem_writes(bad_line);
    good_writes = mem_writes(good_line);

    // The walk writes the good line, loses the failed one, and reports the loss
    u_apb.write(ECC_RETIRE, WAY);
    retire_wait(what, status);
    tb_check(status[1] && !status[2], $sformatf("%s: RETIRE_STATUS %08h, done expected", what,
                                                status));
    tb_check(status[3], $sformatf("%s: RETIRE_STATUS %08h, error expected", what, status));
    tb_check(status[19:16] == 4'(WAY), $sformatf("%s: RETIRE_STATUS way %0d", what,
                                                 status[19:16]));
    reg_expect(ECC_RETIRED, 32'(way_bit(WAY)), '1, {what, ", RETIRED"});
    wait_quiet();
    tb_check(mem_writes(bad_line) == bad_writes, $sformatf(
             "%s: the failed line was written to memory", what));
    tb_check(mem_writes(good_line) == good_writes + 1, $sformatf(
             "%s: the good line was written %0d times, once expected", what,
             mem_writes(good_line) - good_writes));
    tb_check(!l2_lookup(bad_line, entry, found_way), $sformatf(
             "%s: the failed line is still in way %0d", what, found_way));
    errlog_expect(CLASS_DOUBLE_DIRTY, ARRAY_DATA, bad_line, WAY, 1'b1, what);
    irq_expect(IRQ_UNCORRECTABLE, 1'b1, what);
    irq_expect(6, 1'b1, {what, ", retirement done"});
    lost_expect(bad_line, 1'b1, what);

    // Reads of the lost line fail until LOST_CLEAR, the good line reads normally
    set_allow_errors(1'b1);
    ecc_expect_slverr(l1_request(1, REQ_LOAD, bad_line), {what, ", ReadShared of the lost line"});
    wait_quiet();
    set_allow_errors(1'b0);
    ecc_load(0, good_line, {what, ", good line"});
    lost_clear(bad_line, what);
    ecc_load(1, bad_line, {what, ", ReadShared after LOST_CLEAR"});

    // Way back in use
    u_apb.write(ECC_RETIRE_STATUS, 32'hE);
    u_apb.write(ECC_RECOMMISSION, WAY);
    reg_expect(ECC_RETIRED, 32'h0, '1, {what, ", RETIRED after recommissioning"});
    u_apb.write(ECC_IRQ_ENABLE, 32'h0);
    errlog_clear();
  endtask
