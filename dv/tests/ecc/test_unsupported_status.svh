// Sticky status of unsupported requests

  task automatic test_unsupported_status();
    localparam int unsigned REQUESTS = 40;
    addr_t line;
    addr_t other_line;
    int way;
    int core;
    fl2_tb_txn txn;
    fl2_tb_req req;
    logic [31:0] expected;
    logic [31:0] status;
    logic [TAG_CODE_W-1:0] code_before;
    fl2_sram_backdoor_pkg::bd_row_t data_before;
    longint unsigned memory_before;
    longint unsigned snoops_before;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(1);

    // A resident L2-dirty line held by core 0, the target of the other cores' refused
    // requests. Core 0 aims at a line it does not hold.
    line = set_line(2, 17, 32'h2_E000);
    other_line = set_line(3, 18, 32'h2_E001);
    l1_store(0, line, random_line(), '1);
    l1_clean(0, line);
    wait_quiet();
    way = ecc_resident(line, 1'b1, "target");
    if (way < 0) return;
    code_before = ecc_tag_code(line, way);
    data_before = ecc_read_data(line, way);
    memory_before = u_mem.read_count + u_mem.write_count;
    snoops_before = 0;
    foreach (l1[c]) snoops_before += l1[c].snoops_answered;
    errlog_clear();
    reg_expect(ECC_UNSUPPORTED, 32'h0, '1, "UNSUPPORTED after reset");

    for (int i = 0; i < REQUESTS; i++) begin
      core = i % NUM_CORES;
      u_apb.write(ECC_IRQ_ENABLE, (i % 2 == 0) ? 32'h8 : 32'h0);
      txn = random_malformed((core == 0) ? other_line : line);
      what = $sformatf("request %0d: core %0d %s snoop %04b domain %02b bar %02b", i, core,
                       txn.write ? "write" : "read", txn.snoop, txn.domain, txn.bar);
      what = $sformatf("%s len %0d size %0d burst %0d", what, txn.len, txn.size, txn.burst);
      expected = txn.write ? (32'h1 << (16 + core)) : (32'h1 << core);
      req = ace_raw_start(core, txn);
      directed_wait(req, 4000, what);
      tb_check(txn.got_error, $sformatf("%s: not answered SLVERR", what));
      reg_read(ECC_UNSUPPORTED, status);
      tb_check((status & expected) == expected, $sformatf(
               "%s: UNSUPPORTED %08h lacks bit %0d", what, status, $clog2(expected)));
      tb_check((status & ~(32'(core_mask_t'('1)) | (32'(core_mask_t'('1)) << 16))) == 0,
               $sformatf("%s: UNSUPPORTED %08h has bits of cores that do not exist", what,
                         status));
      irq_expect(IRQ_UNSUPPORTED, 1'b1, what);

      // Sticky until written with one, and only the bits written clear
      if (i % 4 == 3) begin
        u_apb.write(ECC_UNSUPPORTED, ~expected);
        reg_read(ECC_UNSUPPORTED, status);
        tb_check((status & expected) == expected, $sformatf(
                 "%s: UNSUPPORTED %08h lost bit %0d to a write of the other bits", what, status,
                 $clog2(expected)));
        u_apb.write(ECC_UNSUPPORTED, 32'hFFFF_FFFF);
        reg_expect(ECC_UNSUPPORTED, 32'h0, '1, {what, ", UNSUPPORTED after clearing"});
        u_apb.write(ECC_IRQ_STATUS, 32'h8);
        irq_expect(IRQ_UNSUPPORTED, 1'b0, {what, ", after clearing"});
      end
    end

    // Nothing reached the bank: same tag entry, same data, no snoop, no memory traffic
    wait_quiet();
    tb_check(ecc_tag_code(line, way) == code_before, "refused requests changed the tag entry");
    tb_check(ecc_read_data(line, way) == data_before, "refused requests changed the L2 data");
    tb_check(u_mem.read_count + u_mem.write_count == memory_before,
             "refused requests caused memory traffic");
    foreach (l1[c]) snoops_before -= l1[c].snoops_answered;
    tb_check(snoops_before == 0, "refused requests caused snoops");
    tb_check(l1_state(0, line) != L1_I, "core 0 lost its copy to a refused request");
    errlog_expect_count(ECC_ERR_UNCORRECTABLE, 0, 0, "refused requests");
    u_apb.write(ECC_IRQ_ENABLE, 32'h0);
    errlog_clear();
    u_apb.write(ECC_UNSUPPORTED, 32'hFFFF_FFFF);
  endtask
