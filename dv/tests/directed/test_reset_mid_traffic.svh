// Resets at chosen points of mixed traffic, then traffic again and checks

  addr_t reset_test_pool[$];
  bit reset_test_running = 1'b0;
  int unsigned reset_test_active = 0;

  function automatic line_strb_t reset_test_strobes();
    if (chance(40)) return '1;
    return line_strb_t'(8'hFF) << (8 * random_range(0, WORDS_PER_LINE - 1));
  endfunction

  task automatic reset_test_traffic(int core);
    fl2_tb_req live[$];
    addr_t addr;
    int unsigned draw;
    while (reset_test_running) begin
      for (int i = live.size() - 1; i >= 0; i--) if (live[i].done) live.delete(i);
      if (in_reset || live.size() >= 4) begin
        @(posedge clk);
        continue;
      end
      addr = reset_test_pool[random_range(0, reset_test_pool.size() - 1)];
      draw = random_range(0, 99);
      if (draw < 35) live.push_back(l1_request(core, REQ_LOAD, addr));
      else if (draw < 65) live.push_back(l1_request(core, REQ_STORE, addr, random_line(),
                                                    reset_test_strobes()));
      else if (draw < 80) live.push_back(l1_request(core, REQ_EVICT, addr));
      else if (draw < 88) live.push_back(l1_request(core, REQ_CLEAN, addr));
      else if (draw < 94) live.push_back(l1_request(core, REQ_DROP, addr));
      else live.push_back(l1_request(core, REQ_WRITE_NOSNOOP, addr, random_line(), '1));
      repeat (random_range(0, 3)) @(posedge clk);
    end
    foreach (live[i]) while (!live[i].done) @(posedge clk);
    reset_test_active--;
  endtask

  // Mask writes keep APB busy; they write the reset value so a reset may cut them anywhere
  task automatic reset_test_apb();
    while (reset_test_running) begin
      if (in_reset) begin
        @(posedge clk);
        continue;
      end
      u_apb.write(OFFSET_MASK_SHADOW + 12'(4 * random_range(0, NUM_CORES - 1)),
                  32'(way_mask_t'('1)));
    end
  endtask

  function automatic bit reset_test_trigger(int unsigned kind);
    case (kind)
      0: return u_mem.writes.size() > 0;
      1: begin
        for (int c = 0; c < NUM_CORES; c++) if (l1[c].snoops.size() > 0) return 1'b1;
        return 1'b0;
      end
      2: return mem_rvalid && u_mem.reads.size() > 0;
      default: return apb_psel && apb_penable;
    endcase
  endfunction

  function automatic string reset_test_trigger_name(int unsigned kind);
    case (kind)
      0: return "reset with a memory write in flight";
      1: return "reset with a snoop outstanding";
      2: return "reset during fill data";
      default: return "reset during an APB transfer";
    endcase
  endfunction

  task automatic test_reset_mid_traffic();
    longint unsigned start;
    logic [31:0] value;
    fl2_tb_req reqs[$];
    int unsigned accepts_before;

    @(posedge clk);
    set_backpressure(1);
    accepts_before = 0;

    // A few hot lines per bank and two sets with more lines than ways
    reset_test_pool.delete();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int t = 0; t < 3; t++) reset_test_pool.push_back(set_line(b, 7, 32'h2100 + t));
    end
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < NUM_WAYS + 3; t++) begin
        reset_test_pool.push_back(set_line(s, 12 + s, 32'h2200 + 16 * s + t));
      end
    end

    for (int round = 0; round < 8; round++) begin
      reset_test_running = 1'b1;
      reset_test_active = NUM_CORES;
      for (int c = 0; c < NUM_CORES; c++) begin
        fork
          automatic int core = c;
          reset_test_traffic(core);
        join_none
      end
      fork
        reset_test_apb();
      join_none

      // Run, then reset at the chosen kind of moment
      wait_cycles(random_range(300, 900));
      start = tb_cycle;
      while (!reset_test_trigger(round % 4) && tb_cycle - start < 5000) @(posedge clk);
      if (reset_test_trigger(round % 4)) scenario_hit(reset_test_trigger_name(round % 4));
      $display("round %0d: %s at cycle %0d", round, reset_test_trigger_name(round % 4),
               tb_cycle);

      // A write held on APB through the reset must not be taken
      u_apb.reset_probe_addr = OFFSET_MASK_SHADOW;
      u_apb.reset_probe_data = 32'h1;
      u_apb.reset_probe = 1'b1;
      apply_reset(random_range(1, 6));
      u_apb.reset_probe = 1'b0;

      // Stop this round's traffic and let it drain
      reset_test_running = 1'b0;
      while (reset_test_active > 0) @(posedge clk);
      wait_quiet();

      tb_check(u_apb.reset_accepts == accepts_before, $sformatf(
               "APB write held through reset answered PREADY in %0d reset cycles",
               u_apb.reset_accepts - accepts_before));
      accepts_before = u_apb.reset_accepts;
      start = tb_cycle;
      do begin
        reg_read(OFFSET_STATUS, value);
        if (tb_cycle - start > 4 * INIT_LIMIT) begin
          tb_error($sformatf("STATUS.init_done still low %0d cycles after reset in traffic",
                             tb_cycle - start));
          break;
        end
      end while (!value[0]);
      for (int c = 0; c < NUM_CORES; c++) begin
        reg_expect(OFFSET_MASK_SHADOW + 12'(4 * c), 32'(way_mask_t'('1)), '1,
                   $sformatf("MASK_SHADOW[%0d] after reset, a write held in reset taken", c));
        reg_expect(OFFSET_MASK_ACTIVE + 12'(4 * c), 32'(way_mask_t'('1)), '1,
                   $sformatf("MASK_ACTIVE[%0d] after reset", c));
      end

      // Every pool line reads back the value memory held at the reset, or written since
      reqs.delete();
      foreach (reset_test_pool[i]) begin
        reqs.push_back(l1_request(int'(i % NUM_CORES), REQ_LOAD, reset_test_pool[i]));
      end
      directed_wait_all(reqs, 20000, $sformatf("round %0d reads after reset", round));
    end

    for (int kind = 0; kind < 4; kind++) scenario_require(reset_test_trigger_name(kind), 1);
    $display("APB write held in reset for %0d cycles, PREADY high in %0d of them",
             u_apb.reset_access_cycles, u_apb.reset_accepts);
    tb_check(u_apb.reset_access_cycles > 0, "no APB access phase was held in reset");
  endtask
