// A fifth lost line in one bank overflows the lost-line list

  task automatic test_lost_overflow();
    localparam int unsigned LOST = LOST_PER_BANK + 1;
    localparam int unsigned WAY = 2;
    addr_t lines[LOST + 1];
    logic [31:0] status;
    int entry;
    int unsigned kept;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(0);
    errlog_clear();
    u_apb.write(ECC_IRQ_ENABLE, 32'h6);

    // Core 0 confined to one way of one set, so each new dirty line evicts the last one
    foreach (lines[i]) begin
      lines[i] = set_line(1, 36, 32'h2_B000 + i);
      if (i < LOST) u_mem.add_write_error_line(addr_line(lines[i]));
    end
    ecc_one_way(0, WAY);
    foreach (lines[i]) begin
      l1_store(0, lines[i], random_line(), '1);
      l1_evict(0, lines[i]);
      wait_quiet();
      if (i == LOST_PER_BANK) begin
        irq_expect(IRQ_FATAL, 1'b0, $sformatf("list full after %0d lost lines", i));
        reg_read(ECC_LOST_STATUS, status);
        tb_check(status[8] == 1'b0, $sformatf("LOST_STATUS %08h with only %0d lines lost",
                                              status, i));
      end
    end
    commit_all_ways();
    foreach (lines[i]) begin
      if (i < LOST) begin
        tb_check(u_mem.line_lost(addr_line(lines[i])), $sformatf(
                 "memory did not refuse the write of %08h", lines[i]));
      end
    end

    // Four entries kept, overflow and the fatal interrupt for the fifth
    what = "five lost lines in one bank";
    kept = 0;
    for (int i = 0; i < LOST; i++) begin
      lost_find(lines[i], entry);
      if (entry >= 0) kept++;
    end
    tb_check(kept == LOST_PER_BANK, $sformatf("%s: %0d of them on the list, %0d expected", what,
                                              kept, LOST_PER_BANK));
    reg_read(ECC_LOST_STATUS, status);
    tb_check(status[8] && status[addr_bank(lines[0])], $sformatf("%s: LOST_STATUS %08h", what,
                                                                 status));
    irq_expect(IRQ_FATAL, 1'b1, what);
    irq_expect(IRQ_UNCORRECTABLE, 1'b1, what);

    // Reads of a listed line are refused
    set_allow_errors(1'b1);
    for (int i = 0; i < LOST; i++) begin
      lost_find(lines[i], entry);
      if (entry >= 0) begin
        ecc_expect_slverr(l1_request(1, REQ_LOAD, lines[i]), {what, ", read of a listed line"});
        break;
      end
    end
    wait_quiet();
    set_allow_errors(1'b0);

    // Clearing every entry empties the list, and overflow is W1C
    u_mem.clear_error_lines();
    u_apb.write(ECC_LOST_CLEAR, 32'h2);
    for (int i = 0; i < LOST; i++) begin
      shadow.reload(addr_line(lines[i]), u_mem.read_line(addr_line(lines[i])));
    end
    reg_read(ECC_LOST_STATUS, status);
    tb_check(status[NUM_BANKS-1:0] == '0 && status[8], $sformatf(
             "LOST_STATUS %08h after clearing every entry, overflow alone expected", status));
    u_apb.write(ECC_LOST_STATUS, 32'h100);
    reg_expect(ECC_LOST_STATUS, 32'h0, '1, "LOST_STATUS after clearing overflow");
    for (int i = 0; i < LOST; i++) begin
      ecc_load(1, lines[i], $sformatf("%s, line %0d after clearing", what, i));
    end
    u_apb.write(ECC_IRQ_ENABLE, 32'h0);
    errlog_clear();
  endtask
