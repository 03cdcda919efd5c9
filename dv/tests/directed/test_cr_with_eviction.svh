// A core answers a snoop and evicts the line, CR and AW on the same edge

  localparam string CR_EVICTION_SCENARIO = "CR and eviction of the watched line on one edge";

  function automatic bit snoop_cr_given(int core, int unsigned first, line_addr_t line,
                                        logic [3:0] kind);
    for (int i = int'(first); i < l1[core].answered.size(); i++) begin
      if (l1[core].answered[i].line == line && l1[core].answered[i].kind == kind) begin
        return l1[core].answered[i].cr_given;
      end
    end
    return 1'b0;
  endfunction

  task automatic test_cr_with_eviction();
    fl2_tb_req read_x;
    fl2_tb_req evict_x;
    addr_t line_x;
    line_addr_t line;
    int unsigned answers;
    longint unsigned due;
    longint unsigned start;
    longint unsigned cr_cycle;
    longint unsigned aw_cycle;

    @(posedge clk);
    set_backpressure(0);
    set_early_decisions(0, 0);
    set_snoop_delay(0, 4, 4);
    l1[0].silent_evict_pct = 0;
    l1[0].record_snoops = 1'b1;

    for (int attempt = 0; attempt < 16 && scenario_count(CR_EVICTION_SCENARIO) < 3; attempt++) begin
      // The bound checker watches the first line requested after a reset
      if (attempt > 0) apply_reset(2);
      wait_quiet();
      line_x = set_line(attempt, 20 + attempt, 32'hE100 + attempt);
      line = addr_line(line_x);

      // Core 0 holds X UniqueDirty
      l1_make_unique(0, line_x, random_line());
      tb_check(l1_state(0, line_x) == L1_UD, $sformatf(
               "setup: core 0 holds %08h in %s, UD expected", line_x,
               state_name(l1_state(0, line_x))));
      wait_quiet();

      // Core 1 reads X, and the snoop to core 0 is answered 4 cycles after its AC
      answers = l1[0].answered.size();
      read_x = l1_request(1, REQ_LOAD, line_x);
      start = tb_cycle;
      do @(negedge clk);
      while (!snoop_waiting(0, line, ACSNOOP_READ_SHARED) && tb_cycle - start < 2000);
      tb_check(snoop_waiting(0, line, ACSNOOP_READ_SHARED), $sformatf(
               "core 1 ReadShared of %08h sent no snoop to core 0 within 2000 cycles", line_x));
      due = 0;
      foreach (l1[0].snoops[i]) begin
        if (l1[0].snoops[i].line == line) due = l1[0].snoops[i].decide_due;
      end

      // The eviction is queued so that the L1 starts it in the edge that answers the snoop,
      // which puts its AW and the CR on the same later edge when both are ready
      while (tb_cycle + 1 < due) @(negedge clk);
      evict_x = l1_request(0, REQ_EVICT, line_x);
      cr_cycle = 0;
      aw_cycle = 0;
      start = tb_cycle;
      while (!(evict_x.done && cr_cycle != 0) && tb_cycle - start < 2000) begin
        @(negedge clk);
        if (cr_cycle == 0 && snoop_cr_given(0, answers, line, ACSNOOP_READ_SHARED)) begin
          cr_cycle = tb_cycle;
        end
        if (aw_cycle == 0 && evict_x.accepted) aw_cycle = tb_cycle;
      end
      $display("attempt %0d: line %08h, CR at %0d, eviction AW at %0d", attempt, line_x,
               cr_cycle, aw_cycle);
      if (cr_cycle != 0 && cr_cycle == aw_cycle) scenario_hit(CR_EVICTION_SCENARIO);

      directed_wait(read_x, 2000, $sformatf("core 1 ReadShared of %08h", line_x));
      tb_check(!read_x.error, $sformatf("core 1 ReadShared of %08h answered with an error",
                                        line_x));
      tb_check(l1_state(0, line_x) == L1_I, $sformatf(
               "core 0 holds %08h in %s after its eviction", line_x,
               state_name(l1_state(0, line_x))));
      wait_quiet();
    end

    l1[0].record_snoops = 1'b0;
    scenario_require(CR_EVICTION_SCENARIO, 3);
  endtask
