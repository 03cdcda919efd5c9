// AXI read errors on fills

  task automatic test_mem_read_error();
    localparam int unsigned ROUNDS = 6;
    addr_t line;
    int core;
    int found_way;
    int unsigned reads_before;
    longint unsigned errors_before;
    tag_entry_t entry;
    fl2_tb_req req;
    string what;

    @(posedge clk);
    ecc_start();
    set_backpressure(1);

    for (int round = 0; round < ROUNDS; round++) begin
      core = round % NUM_CORES;
      line = set_line(round, 46 + round / NUM_BANKS, 32'h2_9000 + round);
      u_apb.write(ECC_IRQ_ENABLE, (round % 2 == 0) ? 32'h2 : 32'h0);
      errlog_clear();
      u_mem.add_read_error_line(addr_line(line));
      reads_before = mem_reads(line);
      errors_before = u_mem.read_error_count;
      what = $sformatf("round %0d: line %08h", round, line);

      // ReadShared, ReadUnique and a partial WriteNoSnoop all need the fill
      set_allow_errors(1'b1);
      case (round % 3)
        0: req = l1_request(core, REQ_LOAD, line);
        1: req = l1_request(core, REQ_STORE, line, random_line(), '1);
        default: begin
          req = l1_request(core, REQ_WRITE_NOSNOOP, line + 16, random_line(), '1);
          req.len = 8'd0;
          req.size = 3'd4;
        end
      endcase
      ecc_expect_slverr(req, {what, ", request needing a fill"});
      wait_quiet();
      set_allow_errors(1'b0);
      tb_check(mem_reads(line) > reads_before, $sformatf("%s: no memory read of the line", what));
      tb_check(u_mem.read_error_count > errors_before, $sformatf(
               "%s: memory returned no read error", what));
      tb_check(!l2_lookup(line, entry, found_way), $sformatf(
               "%s: the line was allocated in way %0d after a failed fill", what, found_way));
      tb_check(l1_state(core, line) == L1_I, $sformatf("%s: core %0d holds the line in %s", what,
                                                       core, state_name(l1_state(core, line))));
      errlog_expect(CLASS_MEMORY_READ, ARRAY_MEMORY, line, -1, 1'b1, what);
      errlog_expect_count(ECC_ERR_UNCORRECTABLE, 1, 1, what);
      irq_expect(IRQ_UNCORRECTABLE, 1'b1, what);

      // Memory recovers and the line reads normally
      u_mem.clear_error_lines();
      ecc_load((core + 1) % NUM_CORES, line, {what, ", ReadShared once memory recovers"});
    end
    u_apb.write(ECC_IRQ_ENABLE, 32'h0);
    errlog_clear();
  endtask
