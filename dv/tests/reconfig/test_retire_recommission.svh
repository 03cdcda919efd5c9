// Retirement under traffic keeps every value, empties the way and keeps it empty, and
// recommissioning lets lines into it again

  task automatic test_retire_recommission();
    way_mask_t masks[NUM_CORES];
    fl2_tb_req reqs[$];
    addr_t lines[$];
    bit was_dirty[24];
    l1_state_e held[24][NUM_CORES];
    int unsigned way;
    int unsigned snooped;
    int unsigned written;
    longint unsigned cycles;
    logic [31:0] value;
    addr_t fill[$];
    addr_t extra;
    int unsigned set;
    int unsigned bank;

    reconfig_setup();
    set_backpressure(1);
    way = NUM_WAYS / 2 - 1;

    // The way to retire holds lines in every state: dirty in an L1, dirty in the L2 with
    // or without sharers, and clean
    foreach (masks[c]) masks[c] = way_bit(way);
    commit_now(masks);
    for (int i = 0; i < 24; i++) begin
      lines.push_back(set_line(i, 2 + i / NUM_BANKS, 32'hC000 + i));
      case (i % 4)
        0: l1_store(i % NUM_CORES, lines[i], random_line(), '1);
        1: begin
          l1_store(i % NUM_CORES, lines[i], random_line(), '1);
          l1_evict(i % NUM_CORES, lines[i]);
        end
        2: begin
          l1_store(i % NUM_CORES, lines[i], random_line(), '1);
          l1_evict(i % NUM_CORES, lines[i]);
          directed_load((i + 1) % NUM_CORES, lines[i]);
        end
        default: begin
          directed_load(i % NUM_CORES, lines[i]);
          directed_load((i + 1) % NUM_CORES, lines[i]);
        end
      endcase
    end
    commit_every_way();
    wait_quiet();
    foreach (lines[i]) begin
      tb_check(l2_way(lines[i]) == int'(way), $sformatf("setup: %08h in way %0d, way %0d expected",
                                                      lines[i], l2_way(lines[i]), way));
      was_dirty[i] = l2_dirty(lines[i]) || l1_state(i % NUM_CORES, lines[i]) == L1_UD;
      for (int c = 0; c < NUM_CORES; c++) held[i][c] = l1_state(c, lines[i]);
    end

    // Traffic on other lines runs through the retirement
    traffic_pool.delete();
    for (int i = 0; i < 48; i++) traffic_pool.push_back(set_line(i, 2 + i % 12, 32'hC800 + i));
    traffic_start(test_seed);
    wait_cycles(300);
    u_apb.write(REG_IRQ_ENABLE, 32'(1) << IRQ_RETIRE_DONE);
    irq_maint_cycles = 0;
    retire_start(way);
    reg_read(OFFSET_STATUS, value);
    tb_check(value[STATUS_RETIRE_BUSY], $sformatf("STATUS %08h does not show retire_busy", value));
    retire_finish(20000, 1'b0, value, cycles);
    $display("retirement of way %0d under traffic done after %0d cycles", way, cycles);
    tb_check(irq_maint_cycles > 0, "irq_maint never rose for the retirement");
    traffic_end();
    wait_quiet();

    // Every copy was back-invalidated and every dirty line written to memory
    snooped = 0;
    written = 0;
    foreach (lines[i]) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        tb_check(l1_state(c, lines[i]) == L1_I, $sformatf(
                 "core %0d holds %08h in %s after its way was retired", c, lines[i],
                 state_name(l1_state(c, lines[i]))));
        if (held[i][c] != L1_I) begin
          if (snoops_to(c, addr_line(lines[i]), ACSNOOP_CLEAN_INVALID, retire_write) > 0) snooped++;
          else tb_error($sformatf("core %0d held %08h and saw no CleanInvalid from the walker", c,
                                  lines[i]));
        end
      end
      tb_check(l2_way(lines[i]) < 0, $sformatf("%08h still valid after the retirement", lines[i]));
      if (was_dirty[i]) begin
        if (memory_writes_of(addr_line(lines[i]), retire_write) > 0) written++;
        expect_memory_current(lines[i], "retired way");
      end else begin
        tb_check(memory_writes_of(addr_line(lines[i]), retire_write) == 0, $sformatf(
                 "clean line %08h written to memory by the walk", lines[i]));
      end
    end
    $display("walk: %0d back-invalidations, %0d dirty lines written", snooped, written);
    tb_check(written > 0 && snooped > 0, "the walk wrote nothing or snooped nobody");

    // The lines come back from memory into other ways, and no fill enters the retired way
    reqs.delete();
    foreach (lines[i]) reqs.push_back(l1_request((i + 2) % NUM_CORES, REQ_LOAD, lines[i]));
    directed_wait_all(reqs, 10000, "reads of the retired lines");
    bank = 1 % NUM_BANKS;
    set = 50;
    for (int t = 0; t < NUM_WAYS + 2; t++) fill.push_back(make_addr(bank, set, 32'hCC00 + t));
    foreach (fill[i]) directed_load(i % NUM_CORES, fill[i]);
    wait_quiet();
    tb_check(lines_in_way(way, 1'b1) == 0, $sformatf("retired way %0d took lines", way));

    // Recommissioned, the only invalid way of the full set takes the next miss
    recommission(way, 1'b0);
    recommission(way, 1'b1);
    extra = make_addr(bank, set, 32'hCCF0);
    directed_load(0, extra);
    tb_check(l2_way(extra) == int'(way), $sformatf(
             "%08h in way %0d after the recommission, the free way %0d expected", extra,
             l2_way(extra), way));
    if (l2_way(extra) == int'(way)) scenario_hit("line allocated in the recommissioned way");
    scenario_require("line allocated in the recommissioned way", 1);
  endtask
