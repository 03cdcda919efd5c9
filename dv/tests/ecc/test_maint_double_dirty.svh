// Double-bit data error in a dirty line found by a set/way clean and invalidate

  task automatic maint_wait(input string what, output logic [31:0] status);
    localparam logic [APB_ADDR_W-1:0] MAINT_STATUS = 12'h070;
    longint unsigned start;
    start = tb_cycle;
    do begin
      ecc_wait_idle(16);
      reg_read(MAINT_STATUS, status);
      if (tb_cycle - start > 40000) begin
        tb_error($sformatf("%s: MAINT_STATUS %08h, not done after 40000 cycles", what, status));
        return;
      end
    end while (status[2:1] == 2'b00);
  endtask

  task automatic test_maint_double_dirty();
    localparam logic [APB_ADDR_W-1:0] MAINT_CMD = 12'h060;
    localparam logic [APB_ADDR_W-1:0] MAINT_SETWAY = 12'h064;
    localparam logic [APB_ADDR_W-1:0] MAINT_STATUS = 12'h070;
    localparam int unsigned WAY = 5;
    localparam int unsigned IRQ_MAINT_DONE = 8;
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

    // Two L2-dirty lines, one of them with a failed word
    bad_line = set_line(0, 35, 32'h2_E000);
    good_line = set_line(NUM_BANKS - 1, 36, 32'h2_E001);
    ecc_place(0, bad_line, WAY, 1'b1);
    ecc_place(1, good_line, WAY, 1'b1);
    wait_quiet();
    way = ecc_resident(bad_line, 1'b1, "failed");
    if (way != WAY || ecc_resident(good_line, 1'b1, "good") != WAY) begin
      tb_error($sformatf("setup: lines not placed in way %0d", WAY));
      return;
    end
    errlog_clear();
    u_apb.write(ECC_IRQ_ENABLE, 32'(1 << IRQ_UNCORRECTABLE) | 32'(1 << IRQ_MAINT_DONE));
    double_plant(bad_line, way, 0, word);
    what = $sformatf("clean and invalidate of every entry, line %08h word %0d", bad_line, word);
    $display("%s", what);
    bad_writes = mem_writes(bad_line);
    good_writes = mem_writes(good_line);

    // The walk writes the good line, loses the failed one, and reports the loss
    u_apb.write(MAINT_SETWAY, 32'h8000_0000);
    u_apb.write(MAINT_CMD, 32'h3);
    maint_wait(what, status);
    tb_check(status[1] && !status[2], $sformatf("%s: MAINT_STATUS %08h, done expected", what,
                                                status));
    tb_check(status[3], $sformatf("%s: MAINT_STATUS %08h, error expected", what, status));
    wait_quiet();
    tb_check(mem_writes(bad_line) == bad_writes, $sformatf(
             "%s: the failed line was written to memory", what));
    tb_check(mem_writes(good_line) == good_writes + 1, $sformatf(
             "%s: the good line was written %0d times, once expected", what,
             mem_writes(good_line) - good_writes));
    tb_check(!l2_lookup(bad_line, entry, found_way), $sformatf(
             "%s: the failed line is still in way %0d", what, found_way));
    tb_check(!l2_lookup(good_line, entry, found_way), $sformatf(
             "%s: the good line is still in way %0d", what, found_way));
    errlog_expect(CLASS_DOUBLE_DIRTY, ARRAY_DATA, bad_line, WAY, 1'b1, what);
    irq_expect(IRQ_UNCORRECTABLE, 1'b1, what);
    irq_expect(IRQ_MAINT_DONE, 1'b1, {what, ", maintenance done"});
    lost_expect(bad_line, 1'b1, what);

    // Reads of the lost line fail until LOST_CLEAR, the good line reads from memory
    set_allow_errors(1'b1);
    ecc_expect_slverr(l1_request(1, REQ_LOAD, bad_line), {what, ", ReadShared of the lost line"});
    wait_quiet();
    set_allow_errors(1'b0);
    ecc_load(0, good_line, {what, ", good line"});
    lost_clear(bad_line, what);
    ecc_load(1, bad_line, {what, ", ReadShared after LOST_CLEAR"});

    u_apb.write(MAINT_STATUS, 32'hE);
    u_apb.write(ECC_IRQ_ENABLE, 32'h0);
    errlog_clear();
  endtask
