// Commit, retirement and maintenance written in the first cycle after reset, with tag rows
// full of valid dirty entries until the block initialises them

  bit first_command_watch = 1'b0;
  int unsigned early_outputs = 0;
  int unsigned fatal_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && first_command_watch) begin
      if (mem_arvalid || mem_awvalid || mem_wvalid || |ace_acvalid) early_outputs++;
      if (irq_fatal) fatal_cycles++;
    end
  end

  // Random entries with correct check bits, all valid and dirty, so a walk of a row that
  // was not initialised would write them to memory
  function automatic void scramble_tags();
    fl2_sram_backdoor_pkg::bd_row_t row;
    tag_entry_t entry;
    logic [TAG_CHECK_W-1:0] check;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int s = 0; s < SETS_PER_BANK; s++) begin
        row = '0;
        for (int w = 0; w < NUM_WAYS; w++) begin
          entry = tag_entry_t'({$urandom, $urandom});
          entry.valid = 1'b1;
          entry.dirty = 1'b1;
          check = '0;
          for (int i = 0; i < TAG_ENTRY_W; i++) if (entry[i]) check ^= tag_columns[i];
          row[w*TAG_CODE_W+:TAG_CODE_W] = {check, entry};
        end
        fl2_sram_backdoor_pkg::bd_write_row(tag_ram_path(b), s, row);
      end
    end
  endfunction

  // Queued while reset is low, so the first setup phase falls on the first edge after it
  task automatic first_commands(int round);
    case (round)
      0: begin
        u_apb.write(OFFSET_COMMIT, 32'h1);
        u_apb.write(REG_RETIRE, 32'd1);
      end
      1: begin
        u_apb.write(REG_MAINT_SETWAY, setway_value(0, 5, 3));
        u_apb.write(REG_MAINT_CMD, {27'd0, 1'b0, 2'b00, MAINT_CLEAN});
      end
      2: begin
        u_apb.write(REG_MAINT_SETWAY, 32'h8000_0000);
        u_apb.write(REG_MAINT_CMD, {27'd0, 1'b0, 2'b00, MAINT_CLEAN_INVALIDATE});
      end
      default: begin
        u_apb.write(REG_MAINT_START, 32'h0);
        u_apb.write(REG_MAINT_END, 32'hFFFF_FFC0);
        u_apb.write(REG_MAINT_CMD, {27'd0, 1'b1, 2'b00, MAINT_CLEAN});
      end
    endcase
  endtask

  task automatic test_first_cycle_commands();
    logic [31:0] status;
    logic [31:0] progress;
    fl2_tb_req reqs[$];
    bit queued;
    longint unsigned start;
    int unsigned busy_bit;
    logic [APB_ADDR_W-1:0] progress_offset;

    reconfig_setup();
    for (int round = 0; round < 4; round++) begin
      busy_bit = (round == 0) ? STATUS_RETIRE_BUSY : STATUS_MAINT_BUSY;
      progress_offset = (round == 0) ? REG_RETIRE_STATUS : REG_MAINT_STATUS;
      queued = 1'b0;
      fork
        begin
          wait (in_reset);
          @(negedge clk);
          scramble_tags();
          first_commands(round);
          queued = 1'b1;
        end
      join_none
      first_command_watch = 1'b1;
      early_outputs = 0;
      fatal_cycles = 0;
      reconfig_logs_clear();
      alloc_masks_reset();
      apply_reset(random_range(2, 6));
      while (!queued) @(posedge clk);

      // Busy while the tags initialise, then done with nothing sent anywhere
      reg_read(OFFSET_STATUS, status);
      if (!status[STATUS_INIT_DONE]) begin
        tb_check(status[busy_bit], $sformatf(
                 "round %0d: STATUS %08h, a command written before init_done must show busy",
                 round, status));
        if (status[busy_bit]) scenario_hit("command busy before the tags are initialised");
      end
      start = tb_cycle;
      do begin
        reg_read(progress_offset, progress);
        if (tb_cycle - start > 30000) break;
      end while (!progress[PROGRESS_DONE] && !progress[PROGRESS_REJECTED]);
      poll_ended();
      tb_check(progress[PROGRESS_DONE] && !progress[PROGRESS_REJECTED] && !progress[PROGRESS_ERROR],
               $sformatf("round %0d: command written in the first cycle ended with %08h", round,
                         progress));
      if (round == 0) begin
        reg_read(OFFSET_COMMIT_STATUS, status);
        tb_check(status[PROGRESS_DONE] && !status[PROGRESS_REJECTED], $sformatf(
                 "round 0: first-cycle commit ended with COMMIT_STATUS %08h", status));
        reg_expect(OFFSET_MASK_ACTIVE, 32'(way_mask_t'('1)), '1,
                   "MASK_ACTIVE[0] after the first-cycle commit");
        reg_expect(REG_RETIRED, 32'(way_bit(1)), '1, "RETIRED after the first-cycle retirement");
      end
      wait_cycles(50);
      reg_read(REG_IRQ_STATUS, status);
      tb_check(status[IRQ_FATAL_ERROR] == 1'b0, $sformatf("round %0d: IRQ_STATUS %08h shows a fatal error",
                                                    round, status));
      tb_check(fatal_cycles == 0, $sformatf("round %0d: irq_fatal high for %0d cycles", round,
                                            fatal_cycles));
      tb_check(early_outputs == 0 && mem_aw_log.size() == 0 && mem_ar_log.size() == 0, $sformatf(
               "round %0d: %0d cycles with memory or snoop valid, %0d AXI writes, %0d AXI reads, with no request made",
               round, early_outputs, mem_aw_log.size(), mem_ar_log.size()));
      first_command_watch = 1'b0;

      // Every set answers normally afterwards, none was marked failed
      reqs.delete();
      for (int i = 0; i < 16; i++) begin
        reqs.push_back(l1_request(i % NUM_CORES, REQ_LOAD,
                                  set_line(i, random_range(0, SETS_PER_BANK - 1), 32'h1F000 + i)));
      end
      directed_wait_all(reqs, 5000, $sformatf("round %0d reads after the commands", round));
      foreach (reqs[i]) tb_check(!reqs[i].error, $sformatf("round %0d: read answered SLVERR", round));
    end
    scenario_require("command busy before the tags are initialised", 3);
  endtask
