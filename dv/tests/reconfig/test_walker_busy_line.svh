// Retirement of a way whose line every core keeps busy

  bit busy_line_stop = 1'b0;
  int unsigned busy_line_running = 0;
  longint unsigned busy_line_ends[$];

  // A core stores the whole line whenever it has lost it, so with every core at it a
  // ReadUnique of the line is waiting in the block at every cycle
  task automatic busy_line_core(int core, addr_t addr);
    fl2_tb_req req;
    while (!busy_line_stop) begin
      if (l1_state(core, addr) == L1_I && !l1[core].busy.exists(addr_line(addr))) begin
        req = l1_request(core, REQ_STORE, addr, random_line(), '1);
        l1_wait(req);
        busy_line_ends.push_back(tb_cycle);
      end else begin
        @(posedge clk);
      end
    end
    busy_line_running--;
  endtask

  function automatic int unsigned busy_line_ends_between(longint unsigned first,
                                                         longint unsigned last);
    int unsigned count;
    count = 0;
    foreach (busy_line_ends[i]) if (busy_line_ends[i] > first && busy_line_ends[i] <= last) count++;
    return count;
  endfunction

  task automatic test_walker_busy_line();
    way_mask_t masks[NUM_CORES];
    line_data_t data;
    addr_t hot;
    int unsigned way;
    longint unsigned cycles;
    longint unsigned written;
    longint unsigned idle;
    bit wanted;
    logic [31:0] status;
    int unsigned passed;

    reconfig_setup();
    set_backpressure(0);
    way = NUM_WAYS - 2;

    // The hot line sits in the way to retire, in the first set the walker visits
    hot = set_line(0, 0, 32'hD000);
    foreach (masks[c]) masks[c] = way_bit(way);
    commit_now(masks);
    l1_load(0, hot, data);
    commit_every_way();
    tb_check(l2_way(hot) == int'(way), $sformatf("%08h is in way %0d, not in way %0d", hot,
                                                 l2_way(hot), way));

    // Slow snoop answers keep each transaction on the line long
    set_snoop_delay(-1, 20, 30);
    busy_line_stop = 1'b0;
    busy_line_running = NUM_CORES;
    busy_line_ends.delete();
    for (int c = 0; c < NUM_CORES; c++) begin
      fork
        automatic int core = c;
        busy_line_core(core, hot);
      join_none
    end
    wait_cycles(200);

    // The line must stay wanted until the walker has written it back
    walk_finished = 1'b0;
    idle = 0;
    retire_start(way);
    fork
      begin
        retire_finish(RETIRE_LIMIT, 1'b0, status, cycles);
        walk_finished = 1'b1;
      end
    join_none
    while (!walk_finished) begin
      if (memory_writes_of(addr_line(hot), retire_write) == 0) begin
        wanted = 1'b0;
        for (int c = 0; c < NUM_CORES; c++) if (l1[c].busy.exists(addr_line(hot))) wanted = 1'b1;
        if (!wanted) idle++;
      end
      @(posedge clk);
    end
    busy_line_stop = 1'b1;
    while (busy_line_running > 0) @(posedge clk);
    set_snoop_delay(-1, 0, 2);

    written = 0;
    foreach (mem_aw_log[i]) begin
      if (mem_aw_log[i].line == addr_line(hot) && mem_aw_log[i].cycle >= retire_write) begin
        written = mem_aw_log[i].cycle;
        break;
      end
    end
    passed = busy_line_ends_between(retire_write, written);
    $display("retirement of way %0d done after %0d cycles, hot line written back %0d cycles after the RETIRE write, %0d ReadUniques of it completed before that and %0d during the whole retirement",
             way, cycles, written ? written - retire_write : 0, passed,
             busy_line_ends_between(retire_write, retire_write + cycles));
    tb_check(idle == 0, $sformatf("no core had a request of the hot line in %0d cycles before the walker wrote it back",
                                  idle));
    tb_check(cycles <= RETIRE_LIMIT, $sformatf("retirement took %0d cycles, limit %0d", cycles,
                                               RETIRE_LIMIT));
    tb_check(written != 0, $sformatf("the walker never wrote back %08h", hot));
    tb_check(written < retire_write + cycles, "the hot line was written back after the retirement ended");
    tb_check(busy_line_ends_between(retire_write, retire_write + cycles) >= 4, $sformatf(
             "only %0d ReadUniques of the hot line completed during the retirement",
             busy_line_ends_between(retire_write, retire_write + cycles)));
    tb_check(memory_reads_of(addr_line(hot), retire_write) >= 1, $sformatf(
             "%08h was not read again after the walker removed it", hot));
    tb_check(l2_way(hot) != int'(way), $sformatf("%08h is still in the retired way", hot));
    recommission(way, 1'b0);
  endtask
