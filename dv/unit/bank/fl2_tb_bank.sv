// Bank unit testbench: one fl2_bank with its ports, L1s and memory played around it
module fl2_tb_bank;
  import fl2_pkg::*;
  import fl2_tb_bank_pkg::*;
  import fl2_tb_bank_model_pkg::*;

  // A bank other than 0 where there is one, so the bank bits of every address matter
  localparam int unsigned BANK_ID = (NUM_BANKS > 1) ? 1 : 0;

  logic clk;
  logic rst_n;

  fl2_bank_req_if bank_req ();
  fl2_rsp_if bank_rsp ();
  fl2_snp_if #(.PEERS(NUM_CORES)) bank_snp ();
  fl2_mem_if bank_mem ();
  fl2_cfg_if bank_cfg ();

  fl2_bank #(
      .BANK_ID(BANK_ID)
  ) u_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (bank_req),
      .rsp  (bank_rsp),
      .snp  (bank_snp),
      .mem  (bank_mem),
      .cfg  (bank_cfg)
  );

  fl2_tb_bank_env u_env (
      .clk(clk),
      .rst_n(rst_n),
      .req(bank_req),
      .rsp(bank_rsp),
      .snp(bank_snp),
      .mem_monitor(bank_mem),
      .cfg(bank_cfg)
  );

  fl2_tb_bank_mem u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .mem  (bank_mem)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  bank_model model;
  string test_name;
  longint unsigned seed;
  longint unsigned cycle_limit;

  // ---------------------------------------------------------------------------------
  // Helpers

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic int other(int unsigned core, int unsigned step = 1);
    return int'((core + step) % NUM_CORES);
  endfunction

  function automatic line_addr_t line_at(int unsigned tag, int unsigned set);
    return model.make_line(tag, set % SETS_PER_BANK);
  endfunction

  function automatic void expect_true(bit condition, string message);
    if (!condition) tb_error($sformatf("%s: %s", test_name, message));
  endfunction

  task automatic wait_done(int id, int unsigned limit = 5000);
    int unsigned waited;
    waited = 0;
    if (id < 0) begin
      tb_error($sformatf("%s: request was not created", test_name));
      return;
    end
    while (model.requests[id].phase != REQ_DONE && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (model.requests[id].phase != REQ_DONE) begin
      tb_error($sformatf(
               "%s: %s not done after %0d cycles", test_name, model.request_text(id), limit));
    end
  endtask

  task automatic wait_granted(int id, int unsigned limit = 1000);
    int unsigned waited;
    waited = 0;
    while (model.requests[id].attempts == 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (model.requests[id].attempts == 0) begin
      tb_error($sformatf("%s: %s never granted", test_name, model.request_text(id)));
    end
  endtask

  task automatic run(int unsigned core, op_e op, line_addr_t line, output int id);
    id = model.issue(core, op, line);
    wait_done(id);
  endtask

  task automatic run_store(int unsigned core, line_addr_t line);
    model.store_random(core, line);
  endtask

  task automatic run_write_back(int unsigned core, line_addr_t line, op_e op, output int id);
    id = model.issue_write_back(core, line, op, 0);
    wait_done(id);
  endtask

  task automatic drain(int unsigned limit = 20000);
    int unsigned waited;
    int unsigned calm;
    waited = 0;
    calm   = 0;
    while (calm < 20 && waited < limit) begin
      @(posedge clk);
      waited++;
      calm = model.quiet() ? calm + 1 : 0;
    end
    if (calm < 20) begin
      tb_error($sformatf(
               "%s: traffic did not drain within %0d cycles (%0d requests open)",
               test_name,
               limit,
               model.outstanding.size()
               ));
    end
  endtask

  task automatic commit(way_mask_t [NUM_CORES-1:0] masks, int unsigned limit = 2000);
    int unsigned waited;
    while (!model.commit_masks(masks)) @(posedge clk);
    waited = 0;
    while (model.commit_pending && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (model.commit_pending)
      tb_error($sformatf("%s: commit not done in %0d cycles", test_name, limit));
  endtask

  function automatic way_mask_t [NUM_CORES-1:0] all_ways();
    way_mask_t [NUM_CORES-1:0] masks;
    for (int unsigned core = 0; core < NUM_CORES; core++) masks[core] = '1;
    return masks;
  endfunction

  function automatic way_mask_t one_way(int unsigned way);
    way_mask_t mask;
    mask = '0;
    mask[way%NUM_WAYS] = 1'b1;
    return mask;
  endfunction

  function automatic int snoops_to(int unsigned core, line_addr_t line, logic [3:0] kind);
    int count;
    count = 0;
    foreach (model.snoop_log[index]) begin
      if (model.snoop_log[index].core == core && model.snoop_log[index].line == line &&
          model.snoop_log[index].snoop == kind) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int last_snoop(int unsigned core, line_addr_t line);
    for (int index = model.snoop_log.size() - 1; index >= 0; index--) begin
      if (model.snoop_log[index].core == core && model.snoop_log[index].line == line) begin
        return index;
      end
    end
    return -1;
  endfunction

  task automatic wait_snoop(int unsigned core, line_addr_t line, int unsigned limit = 2000);
    int unsigned waited;
    waited = 0;
    while (last_snoop(
        core, line
    ) < 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (last_snoop(core, line) < 0) begin
      tb_error($sformatf("%s: no snoop to core %0d for line %h", test_name, core, line));
    end
  endtask

  function automatic int unsigned count_of(int unsigned counts[line_addr_t], line_addr_t line);
    return counts.exists(line) ? counts[line] : 0;
  endfunction

  // Visits the walker had to repeat, counted from the P2 outcome
  longint unsigned walk_revisits;

  always @(posedge clk) begin
    if (!rst_n) walk_revisits <= 0;
    else if (u_bank.p2_walk && u_bank.p2_walk_revisit) walk_revisits <= walk_revisits + 1;
  end

  // Start a walk and wait until the bank reports it finished
  task automatic walk(work_kind_e kind, walk_scope_e scope, int unsigned way, int unsigned set,
                      line_addr_t first, line_addr_t last, output longint took,
                      input int unsigned limit = 20000);
    walk_cmd_t command;
    longint started;
    command = '0;
    command.kind = kind;
    command.scope = scope;
    command.way = way_idx_t'(way);
    command.set = set_idx_t'(set);
    command.first_line = first;
    command.last_line = last;
    @(posedge clk);
    if (kind == WORK_RETIRE) begin
      u_env.retired  <= u_env.retired | one_way(way);
      u_env.retiring <= one_way(way);
    end
    u_env.walk_cmd <= command;
    u_env.walk_start <= 1'b1;
    @(posedge clk);
    u_env.walk_start <= 1'b0;
    started = model.cycle;
    @(posedge clk);
    while (bank_cfg.walk_busy && model.cycle - started < limit) @(posedge clk);
    took = model.cycle - started;
    u_env.retiring <= '0;
    if (bank_cfg.walk_busy) begin
      tb_error($sformatf("%s: %s walk not done after %0d cycles", test_name, kind.name(), limit));
    end
  endtask

  function automatic longint unsigned memory_writes();
    longint unsigned total;
    total = 0;
    foreach (model.aw_count[line]) total += model.aw_count[line];
    return total;
  endfunction

  function automatic int unsigned valid_in_way(int unsigned way);
    tag_row_t row;
    int unsigned count;
    count = 0;
    for (int unsigned set = 0; set < SETS_PER_BANK; set++) begin
      row = model.read_tag_row(set);
      if (row[way].valid) count++;
    end
    return count;
  endfunction

  // Every line of the range that the model knows is up to date in memory, and no L2
  // entry of it is dirty
  function automatic void expect_memory_current(string what, line_addr_t first_line = '0,
                                                line_addr_t last_line = '1);
    line_data_t value;
    int way;
    foreach (model.shadow[key]) begin
      if (!model.shadow_current(key).known || key < first_line || key > last_line) continue;
      value = memory_read(key);
      if (value != model.shadow_current(key).value) begin
        tb_error($sformatf("%s: %s: memory copy of line %h is old", test_name, what, key));
      end
      way = model.find_way(key);
      if (way >= 0 && model.tag_entry(key).dirty) begin
        tb_error($sformatf("%s: %s: line %h still L2-dirty", test_name, what, key));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------
  // Directed tests

  task automatic test_read_miss_hit();
    line_addr_t line;
    int first;
    int second;
    int third;
    model.present_pct = 100;
    line = line_at(12'h101, 3);

    run(0, OP_READ_SHARED, line, first);
    expect_true(count_of(model.ar_count, line) == 1, "miss must read memory once");
    cycles(10);

    // Unloaded hit from another core, granted at once
    second = model.issue(other(0), OP_READ_SHARED, line);
    wait_done(second);
    expect_true(count_of(model.ar_count, line) == 1, "hit must not read memory");
    expect_true(model.requests[second].granted == model.requests[second].presented + 1, $sformatf(
                "idle bank took %0d cycles to grant",
                model.requests[second].granted - model.requests[second].presented
                ));
    expect_true(model.requests[second].answered - model.requests[second].granted == 3, $sformatf(
                "hit answered %0d cycles after grant, expected 3",
                model.requests[second].answered - model.requests[second].granted
                ));
    $display("MEASURE hit_latency grant_to_rsp=%0d present_to_grant=%0d",
             model.requests[second].answered - model.requests[second].granted,
             model.requests[second].granted - model.requests[second].presented - 1);

    // ReadUnique hit invalidates both sharers
    cycles(5);
    run(other(0, 2), OP_READ_UNIQUE, line, third);
    expect_true(count_of(model.ar_count, line) == 1, "unique hit must not read memory");
    for (int unsigned core = 0; core < 2; core++) begin
      if (core != other(0, 2)) begin
        expect_true(snoops_to(core, line, ACSNOOP_CLEAN_INVALID) == 1, $sformatf(
                    "sharer %0d not invalidated", core));
      end
    end
  endtask

  task automatic test_write_hit_miss();
    line_addr_t first_line;
    line_addr_t second_line;
    line_strb_t strb;
    int id;
    tag_entry_t entry;
    line_data_t earlier;
    int unsigned writer;
    first_line = line_at(12'h111, 5);
    second_line = line_at(12'h112, 5);

    // WriteNoSnoop miss with a partial line
    strb = 64'h0000_FF00_00F0_000F;
    id = model.issue(0, OP_WRITE_NOSNOOP, first_line, strb, model.rng.line());
    wait_done(id);
    run(other(0), OP_READ_SHARED, first_line, id);

    // WriteBack hit from the owner
    writer = other(0);
    run(writer, OP_READ_UNIQUE, second_line, id);
    run_store(writer, second_line);
    run_write_back(writer, second_line, OP_WRITE_BACK, id);
    entry = model.tag_entry(second_line);
    expect_true(entry.valid && entry.dirty, "WriteBack hit must leave the line valid and dirty");
    expect_true(!entry.holders[writer], "WriteBack must remove the writer from the holders");
    expect_true(!entry.owner_valid, "WriteBack must clear the owner");
    expect_true(model.read_data_row(model.line_set(second_line), model.find_way(second_line)
                ) == model.shadow_value(second_line), "WriteBack data not in the L2");

    // WriteNoSnoop hit, then a read sees the merge
    strb = 64'hF0F0_0000_0000_FF00;
    id   = model.issue(0, OP_WRITE_NOSNOOP, second_line, strb, model.rng.line());
    wait_done(id);
    run(0, OP_READ_SHARED, second_line, id);

    // WriteBack from a core that holds nothing is dropped
    earlier = model.read_data_row(model.line_set(second_line), model.find_way(second_line));
    id = model.issue(other(0), OP_WRITE_BACK, second_line, '1, model.rng.line(), 1'b0, 1'b1);
    wait_done(id);
    expect_true(!model.requests[id].error, "dropped WriteBack must still answer OKAY");
    expect_true(model.read_data_row(model.line_set(second_line), model.find_way(second_line)
                ) == earlier, "WriteBack from a non-owner changed the L2 copy");
    run(other(0), OP_READ_SHARED, second_line, id);
  endtask

  task automatic test_evict_dirty();
    way_mask_t [NUM_CORES-1:0] masks;
    tag_entry_t entry;
    line_addr_t victim;
    line_addr_t miss;
    int id;
    int unsigned way;
    way = 5;
    victim = line_at(12'h121, 7);
    miss = line_at(12'h122, 7);
    masks = all_ways();
    masks[0] = one_way(way);
    commit(masks);

    // L2-dirty victim whose L1 copy is newer still
    run(0, OP_READ_UNIQUE, victim, id);
    expect_true(model.find_way(victim) == way, "allocation outside the one allowed way");
    run_store(0, victim);
    run_write_back(0, victim, OP_WRITE_CLEAN, id);
    entry = model.tag_entry(victim);
    expect_true(entry.dirty, "WriteClean must make the L2 copy dirty");
    run_store(0, victim);

    run(0, OP_READ_SHARED, miss, id);
    drain();
    expect_true(model.find_way(miss) == way, "miss did not replace the only allowed way");
    expect_true(model.find_way(victim) < 0, "victim still in the L2");
    expect_true(model.l1_state(0, victim) == L1_I, "victim still in the L1");
    expect_true(snoops_to(0, victim, ACSNOOP_CLEAN_INVALID) == 1, "victim not back-invalidated");
    expect_true(count_of(model.aw_count, victim) == 1, $sformatf(
                "victim written %0d times", count_of(model.aw_count, victim)));
    expect_true(memory_image.exists(victim) && memory_image[victim] == model.shadow_value(victim),
                "memory does not hold the newest data of the victim");
    commit(all_ways());
  endtask

  task automatic test_merge_read_shared();
    line_addr_t line;
    int first;
    int second;
    int third;
    u_mem.latency_min = 60;
    u_mem.latency_max = 60;
    line = line_at(12'h131, 9);
    first = model.issue(0, OP_READ_SHARED, line);
    wait_granted(first);
    cycles(5);
    second = model.issue(other(0), OP_READ_SHARED, line);
    third  = NUM_CORES > 2 ? model.issue(other(0, 2), OP_READ_NOSNOOP, line) : -1;
    wait_done(first);
    wait_done(second);
    if (third >= 0) wait_done(third);
    // A merged read may be NACKed and woken, but it is served by the one fill
    expect_true(count_of(model.ar_count, line) == 1, $sformatf(
                "merged misses read memory %0d times", count_of(model.ar_count, line)));
    expect_true(model.requests[second].answered <= model.requests[first].answered + 16, $sformatf(
                "second ReadShared answered %0d cycles after the fill",
                model.requests[second].answered - model.requests[first].answered
                ));
    if (third >= 0) begin
      expect_true(model.requests[third].answered <= model.requests[first].answered + 16, $sformatf(
                  "ReadNoSnoop answered %0d cycles after the fill",
                  model.requests[third].answered - model.requests[first].answered
                  ));
    end
  endtask

  task automatic test_nack_wake();
    line_addr_t line;
    int first;
    int waiters[$];
    int id;
    u_mem.latency_min = 60;
    u_mem.latency_max = 60;
    line = line_at(12'h141, 11);
    first = model.issue(0, OP_READ_UNIQUE, line);
    wait_granted(first);
    cycles(3);
    for (int unsigned core = 1; core < NUM_CORES; core++) begin
      waiters.push_back(model.issue(core, OP_READ_UNIQUE, line));
    end
    wait_done(first);
    foreach (waiters[index]) wait_done(waiters[index]);
    foreach (waiters[index]) begin
      id = waiters[index];
      expect_true(model.requests[id].nacks >= 1, $sformatf(
                  "%s was not NACKed", model.request_text(id)));
      expect_true(model.requests[id].attempts == model.requests[id].nacks + 1, $sformatf(
                  "%s: %0d attempts for %0d NACKs",
                  model.request_text(
                      id
                  ),
                  model.requests[id].attempts,
                  model.requests[id].nacks
                  ));
    end
    expect_true(model.wake_count >= 1, "no wake seen");
    expect_true(count_of(model.ar_count, line) == 1, "waiters must hit after the fill");
  endtask

  task automatic test_victim_reserved();
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t held;
    line_addr_t miss;
    int id;
    int hit;
    int missing;
    int way;
    held = line_at(12'h151, 13);
    miss = line_at(12'h152, 13);
    run(0, OP_READ_UNIQUE, held, id);
    run_store(0, held);
    way = model.find_way(held);
    masks = all_ways();
    masks[1] = one_way(way);
    commit(masks);

    // Core 0 answers slowly, so the hit's MSHR holds the way for a while
    model.snoop_delay_min[0] = 300;
    model.snoop_delay_max[0] = 300;
    hit = model.issue(1, OP_READ_SHARED, held);
    wait_snoop(0, held);
    missing = model.issue(1, OP_READ_SHARED, miss);
    cycles(60);
    expect_true(model.requests[missing].nacks >= 1 || model.requests[missing].phase != REQ_DONE,
                "miss finished while its only way was held");
    expect_true(model.requests[hit].phase != REQ_DONE, "hit finished earlier the snoop answer");
    model.snoop_delay_min[0] = 0;
    model.snoop_delay_max[0] = 12;
    wait_done(hit);
    wait_done(missing);
    expect_true(model.requests[missing].answered > model.requests[hit].answered,
                "miss answered earlier the hit that held its way");
    expect_true(model.find_way(miss) == way, "miss did not land in the only allowed way");
    expect_true(model.find_way(held) < 0, "held line was not evicted");
    commit(all_ways());
  endtask

  task automatic test_snoop_write_back();
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t first_line;
    line_addr_t second_line;
    line_addr_t third_line;
    line_addr_t fourth_line;
    int id;
    int write;
    int read;
    int snoop;
    int way;
    first_line  = line_at(12'h161, 17);
    second_line = line_at(12'h162, 17);
    third_line  = line_at(12'h163, 19);
    fourth_line = line_at(12'h164, 19);

    // ReadUnique snoop meets a WriteBack still in the port
    run(0, OP_READ_UNIQUE, first_line, id);
    run_store(0, first_line);
    write = model.issue_write_back(0, first_line, OP_WRITE_BACK, 0, 1'b1);
    read  = model.issue(1, OP_READ_UNIQUE, first_line);
    wait_snoop(0, first_line);
    cycles(40);
    snoop = last_snoop(0, first_line);
    expect_true(
        model.snoop_log[snoop].write_pending && model.snoop_log[snoop].resp[CR_IS_SHARED] &&
                !model.snoop_log[snoop].resp[CR_DATA_TRANSFER],
        "snoop crossing the WriteBack not answered IsShared without data");
    expect_true(model.requests[read].phase != REQ_DONE, "ReadUnique did not wait for the write");
    model.release_request(write);
    wait_done(write);
    wait_done(read);

    // ReadShared snoop meets a WriteClean
    run(0, OP_READ_UNIQUE, second_line, id);
    run_store(0, second_line);
    write = model.issue_write_back(0, second_line, OP_WRITE_CLEAN, 0, 1'b1);
    read  = model.issue(1, OP_READ_SHARED, second_line);
    wait_snoop(0, second_line);
    cycles(40);
    expect_true(model.requests[read].phase != REQ_DONE, "ReadShared did not wait for the write");
    model.release_request(write);
    wait_done(write);
    wait_done(read);
    expect_true(model.l1_state(0, second_line) == L1_SC, "WriteClean writer must keep a copy");

    // Back-invalidation of a victim meets its WriteBack
    way = 4;
    masks = all_ways();
    masks[0] = one_way(way);
    commit(masks);
    run(0, OP_READ_UNIQUE, third_line, id);
    run_store(0, third_line);
    write = model.issue_write_back(0, third_line, OP_WRITE_BACK, 0, 1'b1);
    read  = model.issue(0, OP_READ_SHARED, fourth_line);
    wait_snoop(0, third_line);
    cycles(40);
    expect_true(model.requests[read].phase != REQ_DONE, "eviction did not wait for the write");
    model.release_request(write);
    wait_done(write);
    wait_done(read);
    drain();
    expect_true(count_of(model.aw_count, third_line) == 1, $sformatf(
                "victim written %0d times", count_of(model.aw_count, third_line)));
    expect_true(memory_image.exists(third_line) && memory_image[third_line] == model.shadow_value(
                third_line), "memory lacks the data of the crossing WriteBack");
    commit(all_ways());
  endtask

  // A WriteClean merges into the eviction of its line before the owner answers the
  // back-invalidation, and the owner then writes again and crosses the snoop with a second
  // write of part of the line, which the eviction must wait for and merge on top
  task automatic evict_crossed(line_addr_t victim, line_addr_t miss, int unsigned way, op_e second);
    way_mask_t [NUM_CORES-1:0] masks;
    int id;
    int first_write;
    int read;
    masks = all_ways();
    masks[0] = one_way(way);
    commit(masks);
    run(0, OP_READ_UNIQUE, victim, id);
    run_store(0, victim);

    model.snoop_delay_min[0] = 60;
    model.snoop_delay_max[0] = 60;
    model.full_strobe_pct = 0;
    first_write = model.issue_write_back(0, victim, OP_WRITE_CLEAN, 0, 1'b1);
    read = model.issue(0, OP_READ_SHARED, miss);
    wait_snoop(0, victim);
    model.release_request(first_write);
    wait_done(first_write);
    run_store(0, victim);
    model.cross_count = 0;
    model.wb_cross_pct = 100;
    model.cross_clean_pct = second == OP_WRITE_CLEAN ? 100 : 0;
    model.cross_hold = 1'b1;
    while (model.cross_count == 0) @(posedge clk);
    model.wb_cross_pct = 0;
    model.cross_hold = 1'b0;
    model.full_strobe_pct = 50;
    model.snoop_delay_min[0] = 0;
    model.snoop_delay_max[0] = 12;

    // The second write reaches the bank well after the snoop answer
    cycles(40);
    expect_true(model.requests[read].phase != REQ_DONE, $sformatf(
                "eviction did not wait for the %s", second.name()));
    model.release_request(model.line_request(0, victim));
    wait_done(read);
    drain();
    expect_true(memory_image.exists(victim) && memory_image[victim] == model.shadow_value(victim),
                $sformatf("memory lacks the data of the crossing %s", second.name()));
    expect_true(model.find_way(victim) < 0, "victim still in the L2");
    run(1, OP_READ_SHARED, victim, id);
    commit(all_ways());
  endtask

  task automatic test_evict_crossing_write();
    evict_crossed(line_at(12'h1C1, 33), line_at(12'h1C2, 33), 9, OP_WRITE_CLEAN);
    evict_crossed(line_at(12'h1C3, 35), line_at(12'h1C4, 35), 10, OP_WRITE_BACK);
  endtask

  // A CleanShared snoop may leave the dirty owner UniqueClean, and it stays owner
  task automatic test_clean_shared_owner();
    line_addr_t line;
    line_addr_t raced;
    tag_entry_t entry;
    int id;
    int clean;
    int snoop;
    int write_back;
    int unsigned waited;
    line = line_at(12'h1E1, 41);
    raced = line_at(12'h1E2, 43);
    model.clean_keep_unique_pct = 100;

    run(0, OP_READ_UNIQUE, line, id);
    run_store(0, line);
    run(1, OP_CLEAN_SHARED, line, clean);
    snoop = last_snoop(0, line);
    expect_true(snoop >= 0 && model.snoop_log[snoop].snoop == ACSNOOP_CLEAN_SHARED &&
                    model.snoop_log[snoop].resp[CR_PASS_DIRTY] &&
                    model.snoop_log[snoop].resp[CR_IS_SHARED],
                "owner did not pass its dirty data and keep the line");
    expect_true(model.l1_state(0, line) == L1_UC, "owner should hold the line UniqueClean");
    entry = model.tag_entry(line);
    expect_true(entry.owner_valid && entry.owner == 0 && entry.holders[0],
                "core 0 is no longer owner after the CleanShared");
    expect_true(!entry.dirty, "line not clean in the L2 after the CleanShared");
    expect_true(memory_read(line) == model.shadow_value(line),
                "memory does not hold the passed data");

    // A silent store, then a read from the other core has to snoop the owner
    run_store(0, line);
    run(1, OP_READ_SHARED, line, id);
    expect_true(snoops_to(0, line, ACSNOOP_READ_SHARED) == 1,
                "read after the silent store did not snoop the owner");

    // The owner stores and writes back while the CleanShared waits for memory
    run(0, OP_READ_UNIQUE, raced, id);
    run_store(0, raced);
    u_mem.w_ready_pct = 5;
    u_mem.latency_min = 60;
    u_mem.latency_max = 60;
    clean = model.issue(1, OP_CLEAN_SHARED, raced);
    waited = 0;
    while (model.l1_state(0, raced) != L1_UC && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    expect_true(model.l1_state(0, raced) == L1_UC, "owner did not keep the raced line");
    run_store(0, raced);
    write_back = model.issue_write_back(0, raced, OP_WRITE_BACK, 0);
    wait_done(write_back);
    expect_true(model.requests[clean].phase != REQ_DONE,
                "the WriteBack did not meet the open CleanShared");
    wait_done(clean);
    u_mem.w_ready_pct = 80;
    u_mem.latency_min = 20;
    drain();
    entry = model.tag_entry(raced);
    expect_true(!entry.owner_valid && !entry.holders[0], "the WriteBack must end the ownership");
    expect_true(model.read_data_row(model.line_set(raced), model.find_way(raced)
                ) == model.shadow_value(raced), "the L2 lost the store written back");
    run(1, OP_READ_SHARED, raced, id);
    model.clean_keep_unique_pct = 50;
  endtask

  // Misses that find every allowed way of their set held or reserved wait, and any
  // release in the set wakes them
  task automatic test_way_wait();
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t held;
    line_addr_t failing;
    line_addr_t waiting;
    line_addr_t first;
    line_addr_t second;
    line_addr_t third;
    int id;
    int holder;
    int failed;
    int waiter;
    int reader;
    int upgrade;
    int filler;
    int last;
    int held_way;
    held = line_at(12'h1F1, 45);
    failing = line_at(12'h1F2, 45);
    waiting = line_at(12'h1F3, 45);
    masks = all_ways();
    masks[0] = one_way(4) | one_way(5);
    commit(masks);

    // A snooping hit holds one way and a fill that will fail holds the other
    run(0, OP_READ_SHARED, held, id);
    held_way = model.find_way(held);
    model.snoop_delay_min[0] = 400;
    model.snoop_delay_max[0] = 400;
    holder = model.issue(1, OP_READ_UNIQUE, held);
    wait_snoop(0, held);
    u_mem.latency_min = 40;
    u_mem.latency_max = 40;
    u_mem.forced_errors[failing] = 1;
    failed = model.issue(0, OP_READ_SHARED, failing);
    wait_granted(failed);
    cycles(3);
    waiter = model.issue(0, OP_READ_SHARED, waiting);
    wait_done(failed);
    wait_done(waiter);
    expect_true(model.requests[failed].error, "failed fill answered without SLVERR");
    expect_true(!model.requests[waiter].error, "miss waiting for a way failed");
    expect_true(model.requests[waiter].nacks >= 1, "miss with no free way was not NACKed");
    expect_true(model.requests[holder].phase != REQ_DONE,
                "the failed fill did not wake the waiting miss before the snooping hit ended");
    expect_true(model.find_way(waiting) >= 0 && model.find_way(waiting) != held_way,
                "waiting miss did not take the released way");
    model.snoop_delay_min[0] = 0;
    model.snoop_delay_max[0] = 12;
    wait_done(holder);
    drain();

    // Two fills outstanding, one of them kept reserved for a woken waiter
    first = line_at(12'h201, 47);
    second = line_at(12'h202, 47);
    third = line_at(12'h203, 47);
    u_mem.latency_min = 60;
    u_mem.latency_max = 60;
    reader = model.issue(0, OP_READ_SHARED, first);
    wait_granted(reader);
    cycles(3);
    upgrade = model.issue(1, OP_READ_UNIQUE, first);
    filler = model.issue(0, OP_READ_SHARED, second);
    wait_granted(filler);
    cycles(3);
    last = model.issue(0, OP_READ_SHARED, third);
    wait_done(reader);
    wait_done(upgrade);
    wait_done(filler);
    wait_done(last);
    u_mem.latency_min = 20;
    drain();
    expect_true(!model.requests[last].error, "miss waiting for a reserved way failed");
    expect_true(model.requests[last].nacks >= 1, "miss with every way reserved was not NACKed");
    expect_true(model.requests[upgrade].nacks >= 1, "ReadUnique did not wait for the fill");
    expect_true(count_of(model.ar_count, first) == 1,
                "the woken waiter's line was evicted before it came back");
    commit(all_ways());
  endtask

  // Order of the requests waiting for a way. A request starts to wait when the bank NACKs
  // it for want of a way (a way wait, or a NACK that is no repeat and comes with no MSHR
  // command but a release) or for a line being evicted, and stops when the bank answers it
  // or allocates its miss. Every miss allocation must go to a request older than every
  // other waiter of its set that may use the way and whose latest NACK was for want of one. The watch keys requests by the bank's own identity
  // (port, read or write, slot), because the model may retire a request in the same edge.
  typedef struct {
    longint since;
    line_addr_t line;
    bit keeps;
  } way_waiter_t;

  bit watch_way_order;
  way_waiter_t way_waiters_seen[int];
  int unsigned way_grants;
  int unsigned contested_grants;
  int unsigned order_breaks;

  function automatic int waiter_key(int unsigned port, bit write, int unsigned slot);
    return int'(port * 64 + (write ? 32 : 0) + slot);
  endfunction

  // A NACK for a line being evicted is told apart from one for want of a way by the
  // victim match of the request's P1 cycle
  bit p1_victim_hit;

  always @(posedge clk) begin
    p1_victim_hit <= rst_n && u_bank.u_pipeline.p1_valid && u_bank.u_pipeline.p1_cam.victim_hit;
  end

  always @(posedge clk) begin
    fl2_bank_pkg::mshr_cmd_t command;
    int key;
    bit refused;
    int unsigned younger;
    longint since;
    way_mask_t [NUM_CORES-1:0] masks;
    command = u_bank.mshr_cmd;
    if (!rst_n) begin
      way_waiters_seen.delete();
    end else if (watch_way_order) begin
      if (bank_rsp.valid && bank_rsp.rsp.kind != RSP_NACK) begin
        way_waiters_seen.delete(waiter_key(bank_rsp.rsp.port, bank_rsp.rsp.is_write,
                                           bank_rsp.rsp.slot));
      end
      key = waiter_key(command.port, op_is_write(command.alloc.op), command.alloc.slot);
      refused = (command.cmd == fl2_bank_pkg::MCMD_WAIT_WAY && !command.no_mshr &&
                 !p1_victim_hit) ||
          (command.cmd inside {fl2_bank_pkg::MCMD_NONE, fl2_bank_pkg::MCMD_RELEASE} &&
           u_bank.u_pipeline.d_rsp_valid &&
           u_bank.u_pipeline.d_rsp_kind == RSP_NACK && !u_bank.u_pipeline.d_self_wake);
      if ((refused || (command.cmd == fl2_bank_pkg::MCMD_WAIT_WAY && !command.no_mshr)) &&
          !way_waiters_seen.exists(key)) begin
        way_waiters_seen[key] = '{since: model.cycle, line: command.alloc.line, keeps: 1'b0};
      end
      // Only a waiter whose latest NACK was for want of a way keeps ways
      if (way_waiters_seen.exists(key) && u_bank.u_pipeline.d_rsp_valid &&
          u_bank.u_pipeline.d_rsp_kind == RSP_NACK && command.cmd != fl2_bank_pkg::MCMD_ALLOC) begin
        way_waiters_seen[key].keeps = refused;
      end else if (way_waiters_seen.exists(key) && refused) begin
        way_waiters_seen[key].keeps = 1'b1;
      end
      if (command.cmd == fl2_bank_pkg::MCMD_ALLOC && command.alloc.miss && !command.alloc.work) begin
        since = way_waiters_seen.exists(key) ? way_waiters_seen[key].since : model.cycle;
        masks = model.current_masks();
        younger = 0;
        foreach (way_waiters_seen[other]) begin
          if (other != key && way_waiters_seen[other].keeps &&
              model.line_set(way_waiters_seen[other].line) == model.line_set(command.alloc.line) &&
              masks[other / 64][command.alloc.way]) begin
            if (way_waiters_seen[other].since < since) begin
              order_breaks++;
              if (order_breaks <= 3)
                tb_error($sformatf(
                       "%s: port %0d slot %0d took way %0d of set %0d, passing port %0d slot %0d waiting since %0d",
                       test_name,
                       command.port,
                       command.alloc.slot,
                       command.alloc.way,
                       model.line_set(
                           command.alloc.line
                       ),
                       other / 64,
                       other % 32,
                       way_waiters_seen[other].since
                       ));
            end else begin
              younger++;
            end
          end
        end
        if (way_waiters_seen.exists(key)) begin
          way_grants++;
          if (younger > 0) contested_grants++;
        end
        way_waiters_seen.delete(key);
      end
    end
  end

  // Reads of three lines of one set by two cores that may allocate into one way only.
  // Every port keeps its read responses in request order, as the ingress does for reads
  // of one ID. A read behind an older one is sent back unless it hits, so it never takes
  // the way that the older reads wait for. The freed way must go to the oldest waiter,
  // or the fills undo each other and no read is answered again.
  task automatic test_way_order();
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t lines[3];
    int ids[$];
    int last[NUM_CORES][3];
    longint due[NUM_CORES][3];
    longint window_end;
    longint worst;
    int id;
    int answered;
    for (int unsigned index = 0; index < 3; index++) lines[index] = line_at(12'h2C1 + index, 53);
    for (int unsigned core = 0; core < NUM_CORES; core++) masks[core] = one_way(5);
    commit(masks);
    u_mem.latency_min = 20;
    u_mem.latency_max = 60;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      model.snoop_delay_min[core] = 0;
      model.snoop_delay_max[core] = 3;
      model.snoop_ready_pct[core] = 100;
    end
    model.present_pct = 100;
    model.same_id_order = 1'b1;
    model.commit_delay_max = 2;
    watch_way_order = 1'b1;

    // The opening of the hang: X, Y and Z from core 0, Z, Y and X from core 1
    ids.push_back(model.issue(0, OP_READ_SHARED, lines[0]));
    cycles(2);
    ids.push_back(model.issue(0, OP_READ_SHARED, lines[1]));
    cycles(1);
    ids.push_back(model.issue(0, OP_READ_SHARED, lines[2]));
    ids.push_back(model.issue(1, OP_READ_SHARED, lines[2]));
    cycles(3);
    ids.push_back(model.issue(1, OP_READ_SHARED, lines[1]));
    cycles(8);
    ids.push_back(model.issue(1, OP_READ_SHARED, lines[0]));
    last[0] = '{ids[0], ids[1], ids[2]};
    last[1] = '{ids[5], ids[4], ids[3]};

    // Each core reads a line again 10 to 60 cycles after its read of it was answered,
    // having dropped its clean copy. The reads stop every 800 cycles until all are
    // answered, because the hang sets in most often when the traffic thins out.
    for (int unsigned phase = 0; phase < 8; phase++) begin
      for (int unsigned core = 0; core < 2; core++) begin
        for (int unsigned index = 0; index < 3; index++) due[core][index] = -1;
      end
      window_end = model.cycle + 800;
      while (model.cycle < window_end) begin
        @(posedge clk);
        for (int unsigned core = 0; core < 2; core++) begin
          for (int unsigned index = 0; index < 3; index++) begin
            if (model.requests[last[core][index]].phase != REQ_DONE) continue;
            if (due[core][index] < 0) begin
              due[core][index] = model.cycle + model.rng.range(10, 60);
            end else if (model.cycle >= due[core][index]) begin
              model.drop_clean(core, lines[index]);
              id = model.issue(core, OP_READ_SHARED, lines[index]);
              if (id >= 0) begin
                ids.push_back(id);
                last[core][index] = id;
                due[core][index] = -1;
              end
            end
          end
        end
      end
      foreach (ids[index]) wait_done(ids[index], 1500);
    end

    answered = 0;
    worst = 0;
    foreach (ids[index]) begin
      id = ids[index];
      if (model.requests[id].phase != REQ_DONE) continue;
      answered++;
      if (model.requests[id].answered - model.requests[id].created > worst) begin
        worst = model.requests[id].answered - model.requests[id].created;
      end
    end
    $display("MEASURE way_order reads=%0d worst_read=%0d way_grants=%0d contested=%0d behind=%0d",
             answered, worst, way_grants, contested_grants, model.behind_count);
    expect_true(order_breaks == 0, $sformatf("%0d allocations passed an older waiter",
                                             order_breaks));
    expect_true(answered == ids.size(), $sformatf("%0d of %0d reads answered", answered,
                                                  ids.size()));
    expect_true(worst <= 1500, $sformatf("a read took %0d cycles", worst));
    expect_true(contested_grants > 0, "no freed way was given while other misses waited for it");
    expect_true(model.behind_count > 0, "no read behind an older read was sent back");
    watch_way_order = 1'b0;
    model.same_id_order = 1'b0;
    commit(all_ways());
  endtask

  // Commands seen at P2 for one line, and the cycle the masks of a commit were applied
  line_addr_t watch_line;
  longint watch_alloc;
  longint masks_applied;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_alloc <= -1;
      masks_applied <= -1;
    end else begin
      if (u_bank.mshr_cmd.cmd == fl2_bank_pkg::MCMD_ALLOC && u_bank.mshr_cmd.alloc.miss
          && u_bank.mshr_cmd.alloc.line == watch_line && watch_alloc < 0) begin
        watch_alloc <= model.cycle;
      end
      if (u_bank.apply_masks) masks_applied <= model.cycle;
    end
  end

  // Applies new masks without waiting for the fills that the commit waits for
  task automatic apply(way_mask_t [NUM_CORES-1:0] masks);
    while (!model.commit_masks(masks)) @(posedge clk);
    while (u_bank.mask_active != masks) @(posedge clk);
  endtask

  // A read that waits for its line to be evicted keeps no way, so the WriteNoSnoop of the
  // core whose write-back the eviction may wait for takes the free way at once. At the top
  // level that write-back can be held behind the WriteNoSnoop's B.
  task automatic test_way_evict_waiter();
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t evicted;
    line_addr_t spare;
    line_addr_t miss;
    line_addr_t written;
    line_data_t data;
    longint started;
    int id;
    int reader;
    int filler;
    int writer;
    evicted = line_at(12'h2E1, 55);
    spare = line_at(12'h2E2, 55);
    miss = line_at(12'h2E3, 55);
    written = line_at(12'h2E4, 55);
    masks = all_ways();
    masks[0] = one_way(4);
    masks[1] = one_way(5);
    commit(masks);
    run(0, OP_READ_UNIQUE, evicted, id);
    run_store(0, evicted);
    run(1, OP_READ_SHARED, spare, id);
    model.drop_clean(1, spare);
    expect_true(model.find_way(evicted) == 4 && model.find_way(spare) == 5,
                "lines not in the ways the test needs");

    // Core 1 may use way 4 only, so its miss evicts the dirty line of core 0
    masks[1] = one_way(4);
    commit(masks);
    model.snoop_delay_min[0] = 300;
    model.snoop_delay_max[0] = 300;
    u_mem.latency_min = 20;
    u_mem.latency_max = 30;
    filler = model.issue(1, OP_READ_SHARED, miss);
    wait_snoop(0, evicted);
    masks[0] = one_way(4) | one_way(5);
    masks[1] = one_way(4) | one_way(5);
    apply(masks);

    // Core 1 reads the line being evicted and waits for it, then core 0 writes
    reader = model.issue(1, OP_READ_SHARED, evicted);
    wait_granted(reader);
    cycles(6);
    expect_true(model.requests[reader].nacks >= 1 && model.requests[reader].phase != REQ_DONE,
                "read of the line being evicted was not held back");
    data = model.rng.line();
    writer = model.issue(0, OP_WRITE_NOSNOOP, written, '1, data);
    started = model.cycle;
    wait_done(writer, 150);
    expect_true(model.requests[filler].phase != REQ_DONE,
                "the eviction ended before the write was answered");
    expect_true(model.find_way(written) == 5, "WriteNoSnoop did not take the free way");
    $display("MEASURE way_evict_waiter write_cycles=%0d", model.cycle - started);
    model.snoop_delay_min[0] = 0;
    model.snoop_delay_max[0] = 12;
    wait_done(filler);
    wait_done(reader);
    drain();
    commit(all_ways());
  endtask

  // A commit that opens a way to a miss waiting for one has the miss allocate within the
  // specification's 16-cycle commit limit, although the fill it waits on is far off
  task automatic test_way_commit_open();
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t first;
    line_addr_t waiting;
    line_addr_t spare;
    line_addr_t other_line;
    int id;
    int filler;
    int waiter;
    int late;
    longint opened;
    first = line_at(12'h2F1, 57);
    waiting = line_at(12'h2F2, 57);
    spare = line_at(12'h2F3, 57);
    other_line = line_at(12'h2F4, 57);
    masks = all_ways();
    masks[0] = one_way(4);
    masks[1] = one_way(5);
    commit(masks);
    run(1, OP_READ_SHARED, spare, id);
    model.drop_clean(1, spare);
    u_mem.latency_min = 150;
    u_mem.latency_max = 150;
    filler = model.issue(0, OP_READ_SHARED, first);
    wait_granted(filler);
    cycles(3);
    watch_line = waiting;
    waiter = model.issue(0, OP_READ_SHARED, waiting);
    wait_granted(waiter);
    cycles(6);
    expect_true(model.requests[waiter].nacks >= 1 && watch_alloc < 0,
                "miss with no allowed way was not held back");

    // Core 0 may now use way 5 as well, and core 1 misses in the set
    masks[0] = one_way(4) | one_way(5);
    apply(masks);
    opened = masks_applied;
    late = model.issue(1, OP_READ_SHARED, other_line);
    while (watch_alloc < 0 && model.cycle - opened < 200) @(posedge clk);
    $display("MEASURE way_commit_open alloc_after=%0d", watch_alloc - opened);
    expect_true(watch_alloc >= 0 && watch_alloc - opened <= 16, $sformatf(
                "waiting miss allocated %0d cycles after the commit opened a way",
                watch_alloc - opened));
    expect_true(model.requests[filler].phase != REQ_DONE,
                "the fill ended before the waiting miss allocated");
    u_mem.latency_min = 20;
    u_mem.latency_max = 60;
    wait_done(filler);
    wait_done(waiter);
    wait_done(late);
    drain();
    commit(all_ways());
  endtask

  // A waiting read that hits a clean line whose data then fails keeps its place in the
  // queue while it waits for the refetch
  task automatic test_way_refetch_place();
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t holder;
    line_addr_t target;
    line_addr_t behind;
    int filler;
    int reader;
    int younger;
    int other_read;
    bit retired;
    bit kept_place;
    holder = line_at(12'h311, 59);
    target = line_at(12'h312, 59);
    behind = line_at(12'h313, 59);
    masks = all_ways();
    masks[0] = one_way(4);
    masks[1] = one_way(5);
    commit(masks);
    u_mem.latency_min = 60;
    u_mem.latency_max = 60;
    filler = model.issue(0, OP_READ_SHARED, holder);
    wait_granted(filler);
    cycles(3);
    reader = model.issue(0, OP_READ_SHARED, target);
    wait_granted(reader);
    cycles(6);
    younger = model.issue(0, OP_READ_SHARED, behind);
    wait_granted(younger);
    cycles(6);
    expect_true(model.requests[reader].nacks >= 1 && model.requests[younger].nacks >= 1,
                "reads with no allowed way were not held back");

    // Core 1 fills the line into its own way, and its data fails before the waiting read
    // comes back for it
    model.refetch_lines[target] = 1'b1;
    other_read = model.issue(1, OP_READ_SHARED, target);
    retired = 1'b0;
    while (!retired) begin
      @(posedge clk);
      retired = u_bank.mshr_cmd.cmd == fl2_bank_pkg::MCMD_RETIRE
          && u_bank.mshr_cmd.alloc.line == target;
    end
    @(posedge clk);
    break_word(target, 5, 3);

    // The read is sent back for the refetch, and must stay ahead of the younger one
    kept_place = 1'b0;
    while (model.requests[reader].phase != REQ_DONE && !kept_place) begin
      @(posedge clk);
      if (u_bank.u_pipeline.self_wake_valid && u_bank.u_pipeline.self_wake_ports[0]
          && bank_rsp.valid && bank_rsp.rsp.kind == RSP_NACK && bank_rsp.rsp.port == 0) begin
        kept_place = 1'b1;
      end
    end
    @(posedge clk);
    if (kept_place) begin
      kept_place = 1'b0;
      for (int unsigned k = 0; k < u_bank.u_way_queue.DEPTH; k++) begin
        if (u_bank.u_way_queue.valid[k]
            && u_bank.u_way_queue.id[k].port == 0 && !u_bank.u_way_queue.id[k].write
            && u_bank.u_way_queue.id[k].slot == model.requests[reader].slot) begin
          kept_place = 1'b1;
          break;
        end
        if (u_bank.u_way_queue.valid[k] && u_bank.u_way_queue.id[k].port == 0
            && u_bank.u_way_queue.id[k].slot == model.requests[younger].slot) begin
          break;
        end
      end
    end
    expect_true(kept_place, "read sent back for the refetch lost its place in the way queue");
    wait_done(reader);
    expect_true(!model.requests[reader].error, "read of the refetched line failed");
    u_mem.latency_min = 20;
    wait_done(filler);
    wait_done(younger);
    wait_done(other_read);
    drain();
    commit(all_ways());
  endtask

  // Reads of every core to more lines of one set than its two allowed ways, the same two
  // for every core. Requests that wait for their turn are woken only when a way they may
  // use stops being kept from them or is released, not at every allocation in the set,
  // so there is no more than one such wake-up per allocation of a waiting miss.
  int unsigned turn_wakes;
  int unsigned queued_allocs;

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_wakes <= 0;
      queued_allocs <= 0;
    end else begin
      turn_wakes <= turn_wakes + $countones(u_bank.way_turn_ports);
      if (u_bank.mshr_cmd.cmd == fl2_bank_pkg::MCMD_ALLOC && u_bank.mshr_cmd.alloc.miss
          && u_bank.mshr_cmd.way_done && u_bank.u_way_queue.present) begin
        queued_allocs <= queued_allocs + 1;
      end
    end
  end

  task automatic test_way_turn_wakes();
    int ids[$];
    int unsigned wakes_before;
    int unsigned allocs_before;
    int unsigned wakes;
    int unsigned allocs;
    way_mask_t [NUM_CORES-1:0] masks;
    for (int unsigned core = 0; core < NUM_CORES; core++) masks[core] = one_way(4) | one_way(5);
    commit(masks);
    u_mem.latency_min = 30;
    u_mem.latency_max = 60;
    wakes_before = turn_wakes;
    allocs_before = queued_allocs;
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned slot = 0; slot < READ_SLOTS; slot++) begin
        for (int unsigned core = 0; core < NUM_CORES; core++) begin
          ids.push_back(model.issue(core, OP_READ_SHARED,
                                    line_at(12'h321 + round * 64 + slot * NUM_CORES + core, 61)));
        end
        cycles(1);
      end
      foreach (ids[index]) wait_done(ids[index], 8000);
      for (int unsigned slot = 0; slot < READ_SLOTS; slot++) begin
        for (int unsigned core = 0; core < NUM_CORES; core++) begin
          model.drop_clean(core, line_at(12'h321 + round * 64 + slot * NUM_CORES + core, 61));
        end
      end
      ids.delete();
    end
    wakes = turn_wakes - wakes_before;
    allocs = queued_allocs - allocs_before;
    $display("MEASURE way_turn_wakes turn_wakes=%0d queued_allocs=%0d", wakes, allocs);
    expect_true(allocs > 0, "no miss allocated after waiting for a way");
    expect_true(wakes > 0, "no request waited for its turn");
    expect_true(wakes <= allocs, $sformatf(
                "%0d wake-ups of requests waiting for their turn for %0d allocations", wakes,
                allocs));
    drain();
    commit(all_ways());
  endtask

  // Reads behind an older read of their port, in the model's same-ID order with the older
  // read held in the model. Such a read is performed only as a hit answered in one pass
  // and is otherwise sent back, with nothing kept for it at the bank.
  //
  // MSHR commands that make a read of a port allocate or wait, by port and slot, and the
  // repeats and held tag rows that a read could leave behind
  int unsigned read_commands[int];
  int unsigned self_wakes[NUM_CORES];
  int unsigned override_loads;

  function automatic int unsigned commands_of(int id);
    int key;
    key = waiter_key(model.requests[id].port, 1'b0, model.requests[id].slot);
    return read_commands.exists(key) ? read_commands[key] : 0;
  endfunction

  always @(posedge clk) begin
    fl2_bank_pkg::mshr_cmd_t command;
    int key;
    bit waits;
    command = u_bank.mshr_cmd;
    waits = command.cmd inside {fl2_bank_pkg::MCMD_WAIT_LINE, fl2_bank_pkg::MCMD_WAIT_MERGED,
                                fl2_bank_pkg::MCMD_WAIT_WAY, fl2_bank_pkg::MCMD_REPEAT};
    if (!rst_n) begin
      read_commands.delete();
      foreach (self_wakes[port]) self_wakes[port] = 0;
      override_loads = 0;
    end else begin
      key = waiter_key(command.port, 1'b0, command.alloc.slot);
      waits |= (command.cmd == fl2_bank_pkg::MCMD_ALLOC && !command.alloc.work) ||
          command.no_wb || command.way_wait;
      if (waits && !op_is_write(command.alloc.op)) begin
        read_commands[key] = (read_commands.exists(key) ? read_commands[key] : 0) + 1;
      end
      for (int unsigned port = 0; port < NUM_CORES; port++) begin
        if (u_bank.self_wake_valid && u_bank.self_wake_ports[port]) self_wakes[port]++;
      end
      if (u_bank.u_pipeline.u_resolve.u_update.override_load) override_loads++;
    end
  end

  task automatic wait_sent_back(int id, int unsigned limit = 2000);
    int unsigned waited;
    waited = 0;
    while (model.requests[id].sent_back == 0 && model.requests[id].phase != REQ_DONE &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // The read was sent back once, never allocated or waited on an MSHR, and no MSHR, way
  // queue entry, write-back entry wait or repeat names its port
  task automatic expect_sent_back(int id, int unsigned commands, string what);
    int unsigned port;
    bit kept;
    port = model.requests[id].port;
    wait_sent_back(id);
    kept = model.requests[id].phase == REQ_DONE || model.requests[id].sent_back != 1;
    expect_true(model.requests[id].sent_behind && !kept, $sformatf(
                "%s: read behind an older read was not sent back", what));
    expect_true(commands_of(id) == commands, $sformatf(
                "%s: read sent back allocated or waited on an MSHR", what));
    cycles(2);
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      kept = u_bank.u_mshr.u_entries.line_waiters[m][port] ||
          u_bank.u_mshr.u_entries.merged_ports[m][port] ||
          u_bank.u_mshr.u_entries.way_waiters[m][port] ||
          u_bank.u_mshr.u_entries.mshr_waiters[m][port] ||
          u_bank.u_mshr.u_entries.reserved_ports[m][port];
      expect_true(!kept, $sformatf("%s: MSHR %0d keeps port %0d", what, m, port));
    end
    kept = u_bank.wb_waiters[port] || u_bank.u_mshr.u_entries.repeat_ports[port];
    expect_true(!kept, $sformatf("%s: port %0d waits for an entry or a repeat", what, port));
    expect_true(!queued(id), $sformatf("%s: read sent back is in the way queue", what));
  endtask

  // Whether a request is in the way queue, and whether it waits there for its turn
  function automatic bit queued(int id, bit turn = 1'b0);
    fl2_bank_pkg::waiter_id_t name;
    name = '{
        port: model.requests[id].port,
        write: op_is_write(model.requests[id].op),
        slot: model.requests[id].slot
    };
    for (int unsigned k = 0; k < u_bank.u_way_queue.DEPTH; k++) begin
      if (u_bank.u_way_queue.valid[k] && !u_bank.u_way_queue.leaving[k] &&
          u_bank.u_way_queue.id[k] == name && (u_bank.u_way_queue.turn[k] || !turn)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned snoops_of(line_addr_t line);
    int unsigned count;
    count = 0;
    foreach (model.snoop_log[index]) begin
      if (model.snoop_log[index].line == line) count++;
    end
    return count;
  endfunction

  function automatic bit reserved_for(line_addr_t line, int unsigned port);
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      if (u_bank.u_mshr.u_entries.state[m] == fl2_bank_pkg::M_RESERVED &&
          u_bank.u_mshr.u_entries.line[m] == line &&
          u_bank.u_mshr.u_entries.reserved_ports[m][port]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic wait_nacks(int id, int unsigned count, int unsigned limit = 2000);
    int unsigned waited;
    waited = 0;
    while (model.requests[id].nacks < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (model.requests[id].nacks < count) begin
      tb_error($sformatf("%s: %s not NACKed %0d times", test_name, model.request_text(id), count));
    end
  endtask

  // One read of port 1 behind its held older read, sent back for the reason `what`
  task automatic behind_sent_back(line_addr_t line, string what, output int id);
    int unsigned commands;
    int unsigned snoops;
    int unsigned wakes;
    snoops = snoops_of(line);
    wakes = self_wakes[1];
    id = model.issue(1, OP_READ_SHARED, line);
    commands = commands_of(id);
    expect_sent_back(id, commands, what);
    expect_true(snoops_of(line) == snoops, $sformatf("%s: read sent back snooped", what));
    expect_true(self_wakes[1] == wakes, $sformatf("%s: read sent back is repeated", what));
  endtask

  task automatic test_read_behind();
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t hit_line;
    line_addr_t unique_line;
    line_addr_t owned_line;
    line_addr_t miss_line;
    line_addr_t busy_line;
    line_addr_t merge_line;
    line_addr_t reserved_line;
    line_addr_t failed_line;
    line_addr_t tag_line;
    line_addr_t evicted_line;
    line_addr_t evicting_line;
    line_addr_t held_line;
    line_addr_t no_way_line;
    fl2_sram_backdoor_pkg::bd_row_t tag_row;
    int readers[$];
    int id;
    int older;
    int reader;
    int reserver;
    int waiter;
    int holder;
    int failed_way;
    int tag_way;
    int unsigned snoops;
    int unsigned loads;
    int unsigned reads;
    int unsigned waited;
    bit answered;
    hit_line = line_at(12'h361, 48);
    unique_line = line_at(12'h36D, 48);
    owned_line = line_at(12'h362, 49);
    miss_line = line_at(12'h363, 50);
    busy_line = line_at(12'h364, 51);
    merge_line = line_at(12'h365, 52);
    reserved_line = line_at(12'h366, 53);
    failed_line = line_at(12'h367, 54);
    tag_line = line_at(12'h368, 55);
    evicted_line = line_at(12'h369, 56);
    evicting_line = line_at(12'h36A, 56);
    held_line = line_at(12'h36B, 57);
    no_way_line = line_at(12'h36C, 57);
    model.same_id_order = 1'b1;
    model.same_id_ports = core_mask_t'(2);
    u_mem.latency_min = 150;
    u_mem.latency_max = 150;

    // Lines held by core 0, and one that core 1 takes and that stays reserved for a
    // waiting read of core 0, all before core 1 has a read waiting
    run(0, OP_READ_SHARED, hit_line, id);
    run(1, OP_READ_SHARED, unique_line, id);
    model.drop_clean(1, unique_line);
    run(0, OP_READ_UNIQUE, owned_line, id);
    clean_resident(failed_line, failed_way);
    run(0, OP_READ_SHARED, tag_line, id);
    tag_way  = model.find_way(tag_line);
    reserver = model.issue(1, OP_READ_UNIQUE, reserved_line);
    wait_granted(reserver);
    cycles(4);
    waiter = model.issue(0, OP_READ_SHARED, reserved_line);
    wait_nacks(waiter, 1);
    model.requests[waiter].hold = 1'b1;
    wait_done(reserver);
    model.drop_clean(1, reserved_line);
    expect_true(reserved_for(reserved_line, 0), "line not reserved for the waiting read");

    // A clean hit is answered. Every other outcome sends the read back.
    older = model.issue(1, OP_READ_SHARED, line_at(12'h360, 47), '1, '0, 1'b1);
    cycles(1);
    reader = model.issue(1, OP_READ_SHARED, hit_line);
    readers.push_back(reader);
    wait_granted(reader);
    while (model.requests[reader].kind != RSP_DATA && model.requests[reader].sent_back == 0 &&
           model.cycle - model.requests[reader].granted < 20) begin
      @(posedge clk);
    end
    answered = model.requests[reader].kind == RSP_DATA && !model.requests[reader].error;
    answered &= model.requests[reader].sent_behind && model.requests[reader].sent_back == 0;
    expect_true(answered, "clean hit behind an older read was not answered");

    // A ReadUnique of a line that only the requester holds in the directory
    snoops = snoops_of(unique_line);
    reader = model.issue(1, OP_READ_UNIQUE, unique_line);
    readers.push_back(reader);
    wait_granted(reader);
    while (model.requests[reader].kind != RSP_DATA && model.requests[reader].sent_back == 0 &&
           model.cycle - model.requests[reader].granted < 20) begin
      @(posedge clk);
    end
    answered = model.requests[reader].kind == RSP_DATA && !model.requests[reader].error;
    answered &= model.requests[reader].sent_behind && model.requests[reader].sent_back == 0;
    answered &= snoops_of(unique_line) == snoops;
    expect_true(answered,
                "ReadUnique hit of the requester's own line behind an older read was not answered");

    behind_sent_back(owned_line, "snoop", reader);
    readers.push_back(reader);
    expect_true(model.l1_state(0, owned_line) == L1_UC, "owner lost its line");
    behind_sent_back(miss_line, "miss", reader);
    readers.push_back(reader);
    expect_true(count_of(model.ar_count, miss_line) == 0, "missed read sent back read memory");
    holder = model.issue(0, OP_READ_UNIQUE, busy_line);
    wait_granted(holder);
    cycles(4);
    behind_sent_back(busy_line, "busy line", reader);
    readers.push_back(reader);
    holder = model.issue(0, OP_READ_SHARED, merge_line);
    wait_granted(holder);
    cycles(4);
    behind_sent_back(merge_line, "fill to merge onto", reader);
    readers.push_back(reader);
    behind_sent_back(reserved_line, "line reserved for another port", reader);
    readers.push_back(reader);
    expect_true(reserved_for(reserved_line, 0), "reservation for the other port was lost");

    // The woken read of core 0 comes back to its reservation marked behind, is sent back
    // and gives the reservation up without snooping core 1
    snoops = snoops_of(reserved_line);
    model.force_behind[waiter] = 1'b1;
    model.requests[waiter].hold = 1'b0;
    expect_sent_back(waiter, commands_of(waiter), "own reservation");
    expect_true(!reserved_for(reserved_line, 0) && snoops_of(reserved_line) == snoops,
                "read sent back kept or used its reservation");
    model.force_behind.delete(waiter);
    wait_done(waiter);
    model.release_request(older);
    wait_done(older);
    foreach (readers[index]) wait_done(readers[index]);
    readers.delete();

    // Outcomes of P3 and of a tag error: the refetch of a failed clean line and the
    // correction of the tag row go ahead, with no repeat and no held row for the read
    older = model.issue(1, OP_READ_SHARED, line_at(12'h370, 47), '1, '0, 1'b1);
    cycles(1);
    break_word(failed_line, failed_way, 3);
    reads = count_of(model.ar_count, failed_line);
    behind_sent_back(failed_line, "refetch", reader);
    readers.push_back(reader);
    waited = 0;
    while (model.ar_count[failed_line] == reads && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    expect_true(count_of(model.ar_count, failed_line) == reads + 1,
                "failed clean line not refetched for a read sent back");

    tag_row = fl2_sram_backdoor_pkg::bd_read_row(model.tag_path, model.line_set(tag_line));
    @(negedge clk);
    fl2_sram_backdoor_pkg::bd_flip(model.tag_path, model.line_set(tag_line),
                                   tag_way * TAG_CODE_W + 3);
    loads = override_loads;
    behind_sent_back(tag_line, "tag error", reader);
    readers.push_back(reader);
    answered = fl2_sram_backdoor_pkg::bd_read_row(model.tag_path, model.line_set(tag_line)) ==
        tag_row;
    expect_true(answered, "tag row not corrected for a read sent back");
    expect_true(override_loads == loads, "corrected tag row held for a read sent back");

    // A line being evicted, and a miss with no allowed way free
    masks = all_ways();
    masks[0] = one_way(4);
    commit(masks);
    run(0, OP_READ_UNIQUE, evicted_line, id);
    model.snoop_delay_min[0] = 300;
    model.snoop_delay_max[0] = 300;
    holder = model.issue(0, OP_READ_SHARED, evicting_line);
    wait_snoop(0, evicted_line);
    behind_sent_back(evicted_line, "line being evicted", reader);
    readers.push_back(reader);
    model.snoop_delay_min[0] = 0;
    model.snoop_delay_max[0] = 12;
    wait_done(holder);
    masks[0] = one_way(5);
    masks[1] = one_way(5);
    commit(masks);
    holder = model.issue(0, OP_READ_SHARED, held_line);
    wait_granted(holder);
    cycles(4);
    behind_sent_back(no_way_line, "no allowed way", reader);
    readers.push_back(reader);

    model.release_request(older);
    wait_done(older);
    foreach (readers[index]) wait_done(readers[index]);
    foreach (readers[index]) begin
      expect_true(!model.requests[readers[index]].error, $sformatf(
                  "%s answered SLVERR", model.request_text(readers[index])));
    end
    expect_row_repaired(failed_line, failed_way, "read behind an older read");
    $display("MEASURE read_behind sent_back=%0d", model.behind_count);
    expect_true(model.behind_count == 10, $sformatf(
                "%0d reads sent back, 10 expected", model.behind_count));
    u_mem.latency_min   = 20;
    u_mem.latency_max   = 60;
    model.same_id_order = 1'b0;
    model.same_id_ports = '1;
    drain();
    commit(all_ways());
  endtask

  // A miss that waits for its turn for a way holds no place on its line. Core 0 may use
  // one way, kept for an older waiter of core 0 that the test holds back. Core 1 fills the
  // line into a way of its own and reads it again and again, and each of those reads is
  // performed ahead of the waiting miss. The miss is answered soon after the older waiter
  // takes the way.
  task automatic test_way_wait_line();
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t owned;
    line_addr_t filled;
    line_addr_t kept;
    line_addr_t line;
    int id;
    int holder;
    int keeper;
    int waiter;
    int passes;
    int turns;
    longint started;
    longint allocated;
    longint waited;
    owned = line_at(12'h381, 46);
    filled = line_at(12'h382, 46);
    kept = line_at(12'h383, 46);
    line = line_at(12'h384, 46);
    masks = all_ways();
    masks[0] = one_way(4);
    masks[1] = one_way(4);
    commit(masks);
    run(1, OP_READ_UNIQUE, owned, id);
    masks[1] = one_way(5);
    commit(masks);
    u_mem.latency_min = 20;
    u_mem.latency_max = 20;

    // The eviction of core 1's line holds the way while an older miss is refused, and
    // the way is then kept for that miss while the test holds it back
    model.snoop_delay_min[1] = 200;
    model.snoop_delay_max[1] = 200;
    holder = model.issue(0, OP_READ_SHARED, filled);
    wait_snoop(1, owned);
    keeper = model.issue(0, OP_READ_SHARED, kept);
    wait_nacks(keeper, 1);
    model.requests[keeper].hold = 1'b1;
    wait_done(holder);
    model.snoop_delay_min[1] = 0;
    model.snoop_delay_max[1] = 12;
    turns = turn_wakes;
    waiter = model.issue(0, OP_READ_SHARED, line);
    wait_nacks(waiter, 1);
    expect_true(queued(waiter, 1'b1), "miss did not wait for its turn for a way");

    // Reads of the line by core 1 while the miss waits
    passes  = 0;
    started = model.cycle;
    while (model.cycle - started < 600 && model.requests[waiter].phase != REQ_DONE) begin
      run(1, OP_READ_SHARED, line, id);
      model.drop_clean(1, line);
      if (model.requests[waiter].phase != REQ_DONE) passes++;
    end
    expect_true(turn_wakes == turns && model.requests[waiter].phase != REQ_DONE,
                "waiting miss was woken before the older waiter took the way");
    watch_line = kept;
    model.release_request(keeper);
    wait_done(keeper);
    allocated = watch_alloc;
    wait_done(waiter);
    $display("MEASURE way_wait_line passes=%0d answered_after_way=%0d", passes,
             model.requests[waiter].answered - allocated);
    expect_true(passes > 1, $sformatf("%0d reads of core 1 passed the waiting miss", passes));
    waited = model.requests[waiter].answered - allocated;
    expect_true(allocated >= 0 && waited <= 64, $sformatf(
                "waiting miss answered %0d cycles after the older waiter took the way", waited));
    drain();
    commit(all_ways());
  endtask

  // CleanShared and CleanInvalid that miss while the line's write-back is still on its way
  // to memory must wait for its B
  task automatic clean_behind_write_back(line_addr_t victim, line_addr_t miss, int unsigned way,
                                         op_e clean);
    way_mask_t [NUM_CORES-1:0] masks;
    int id;
    int read;
    int cleaner;
    masks = all_ways();
    masks[0] = one_way(way);
    commit(masks);
    run(0, OP_READ_UNIQUE, victim, id);
    run_store(0, victim);
    u_mem.w_ready_pct = 5;
    u_mem.latency_min = 60;
    u_mem.latency_max = 60;
    read = model.issue(0, OP_READ_SHARED, miss);
    while (count_of(model.aw_count, victim) == 0) @(posedge clk);
    cleaner = model.issue(1, clean, victim);
    wait_done(cleaner);
    wait_done(read);
    u_mem.w_ready_pct = 80;
    u_mem.latency_min = 20;
    drain();
    commit(all_ways());
  endtask

  task automatic test_clean_after_evict();
    clean_behind_write_back(line_at(12'h1D1, 37), line_at(12'h1D2, 37), 11, OP_CLEAN_SHARED);
    clean_behind_write_back(line_at(12'h1D3, 39), line_at(12'h1D4, 39), 12, OP_CLEAN_INVALID);
  endtask

  // An Evict that reaches the bank while its line is the victim of another miss must still
  // take the core out of the holders, which the back-invalidation alone would not show
  task automatic test_evict_victim_holder();
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t victim;
    line_addr_t miss;
    tag_entry_t entry;
    int id;
    int read;
    int evict;
    int unsigned way;
    way = 6;
    victim = line_at(12'h1E1, 41);
    miss = line_at(12'h1E2, 41);
    masks = all_ways();
    masks[0] = one_way(way);
    commit(masks);
    run(0, OP_READ_SHARED, victim, id);
    run(1, OP_READ_SHARED, victim, id);
    entry = model.tag_entry(victim);
    expect_true(entry.holders[0] && entry.holders[1], "both cores should hold the victim");

    // Hold the back-invalidation of core 1 while its Evict goes in
    model.snoop_delay_min[1] = 80;
    model.snoop_delay_max[1] = 80;
    read = model.issue(0, OP_READ_SHARED, miss);
    wait_snoop(1, victim);
    evict = model.issue(1, OP_EVICT, victim);
    wait_done(evict, 60);
    expect_true(model.requests[read].phase != REQ_DONE && model.find_way(victim) == int'(way),
                "Evict did not meet the eviction of its line");
    entry = model.tag_entry(victim);
    expect_true(!entry.holders[1], "Evict of a victim line left the core among the holders");
    expect_true(entry.holders[0], "Evict of core 1 removed core 0 from the holders");

    model.snoop_delay_min[1] = 0;
    model.snoop_delay_max[1] = 12;
    wait_done(read);
    drain();
    expect_true(model.find_way(victim) < 0, "victim still in the L2");
    commit(all_ways());
  endtask

  // A double-bit error in an L2-dirty line fails every read of it, and the line stays
  task automatic test_data_double_error();
    line_addr_t line;
    int id;
    int read;
    int way;
    int unsigned row;
    int unsigned first_bit;
    int unsigned second_bit;
    line = line_at(12'h1F1, 43);
    run(0, OP_READ_UNIQUE, line, id);
    run_store(0, line);
    run_write_back(0, line, OP_WRITE_BACK, id);
    way = model.find_way(line);
    expect_true(way >= 0 && model.tag_entry(line).dirty,
                "WriteBack did not leave the line L2-dirty");
    if (way < 0) return;

    // Two bits of word 3
    row = model.line_set(line) * NUM_WAYS + way;
    first_bit = 3 * WORD_W + 5;
    second_bit = 3 * WORD_W + 41;
    @(negedge clk);
    fl2_sram_backdoor_pkg::bd_flip(model.data_path, row, first_bit);
    fl2_sram_backdoor_pkg::bd_flip(model.data_path, row, second_bit);

    for (int unsigned attempt = 0; attempt < 2; attempt++) begin
      read = model.issue(other(0, attempt), OP_READ_SHARED, line);
      model.may_fail[read] = 1'b1;
      wait_done(read);
      expect_true(model.requests[read].error, $sformatf(
                  "read %0d of a line with a double-bit data error not answered SLVERR", attempt));
    end
    expect_true(model.find_way(line) == way, "line with a double-bit data error left the L2");

    // Repair the word so the closing array check sees good codes
    @(negedge clk);
    fl2_sram_backdoor_pkg::bd_flip(model.data_path, row, first_bit);
    fl2_sram_backdoor_pkg::bd_flip(model.data_path, row, second_bit);
    run(1, OP_READ_SHARED, line, id);
    expect_true(!model.requests[id].error, "read after the repair answered SLVERR");
  endtask

  // Error reports of the bank, counted per class and line
  int unsigned error_reports[logic [LINE_ADDR_W+2:0]];

  function automatic int unsigned reports_of(err_class_e kind, line_addr_t line);
    logic [LINE_ADDR_W+2:0] key;
    key = {kind, line};
    return error_reports.exists(key) ? error_reports[key] : 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && bank_cfg.err_valid) begin
      error_reports[{bank_cfg.err_report.err_class, bank_cfg.err_report.line}] =
          reports_of(bank_cfg.err_report.err_class, bank_cfg.err_report.line) + 1;
    end
  end

  // A failed clean line logged once as such, and never as a dirty one
  function automatic void expect_clean_report(line_addr_t line, string what);
    expect_true(reports_of(ERR_DOUBLE_CLEAN, line) == 1, $sformatf(
                "%s: %0d reports of a failed clean line, one expected", what,
                reports_of(ERR_DOUBLE_CLEAN, line)));
    expect_true(reports_of(ERR_DOUBLE_DIRTY, line) == 0, $sformatf(
                "%s: the failure was reported as one of a dirty line", what));
  endfunction

  // Writes whose merge read found a failed word while another MSHR held the line, so that
  // MSHR read the line for them
  longint unsigned merge_refills;

  always @(posedge clk) begin
    if (!rst_n) merge_refills <= 0;
    else if (u_bank.mshr_cmd.cmd == fl2_bank_pkg::MCMD_MERGE_REFILL)
      merge_refills <= merge_refills + 1;
  end

  // Two bits of one word of the line's data row, through the back door
  task automatic break_word(line_addr_t line, int unsigned way, int unsigned word);
    int unsigned row;
    row = model.line_set(line) * NUM_WAYS + way;
    @(negedge clk);
    fl2_sram_backdoor_pkg::bd_flip(model.data_path, row, word * WORD_W + 7);
    fl2_sram_backdoor_pkg::bd_flip(model.data_path, row, word * WORD_W + 50);
  endtask

  // The data row holds the line's latest value with good check bytes
  function automatic void expect_row_repaired(line_addr_t line, int way, string what);
    if (way < 0) return;
    expect_true(model.read_data_row(model.line_set(line), way) == model.shadow_value(line),
                $sformatf("%s: the refetched row does not hold the line", what));
  endfunction

  // A clean line that a test breaks, resident in way `way`
  task automatic clean_resident(line_addr_t line, output int way);
    int id;
    run(0, OP_READ_SHARED, line, id);
    way = model.find_way(line);
    expect_true(way >= 0 && !model.tag_entry(line).dirty, $sformatf(
                "line %h not resident and clean after its fill", line));
    model.refetch_lines[line] = 1'b1;
  endtask

  // Reads of clean lines with a failed word are answered OKAY from a refetch into the same
  // way, and the tag entry is left as a hit would leave it
  task automatic test_refetch_read();
    op_e ops[3];
    line_addr_t line;
    int way;
    int read;
    int unsigned reads_before;
    tag_entry_t entry;
    string what;
    ops = '{OP_READ_SHARED, OP_READ_UNIQUE, OP_READ_NOSNOOP};
    foreach (ops[index]) begin
      line = line_at(12'h1C1 + index, 47 + index);
      what = $sformatf("%s of line %h", ops[index].name(), line);
      clean_resident(line, way);
      if (way < 0) continue;
      break_word(line, way, 2 * index + 1);
      reads_before = count_of(model.ar_count, line);
      read = model.issue(other(0), ops[index], line);
      wait_done(read);
      expect_true(!model.requests[read].error, $sformatf("%s answered SLVERR", what));
      expect_true(model.requests[read].nacks >= 1, $sformatf(
                  "%s was not held back for the refetch", what));
      expect_true(count_of(model.ar_count, line) == reads_before + 1, $sformatf(
                  "%s made %0d memory reads of the line, one refetch expected", what,
                  count_of(model.ar_count, line) - reads_before));
      expect_true(model.find_way(line) == way, $sformatf("%s moved the line", what));
      entry = model.tag_entry(line);
      expect_true(entry.holders[other(0)] || ops[index] == OP_READ_NOSNOOP, $sformatf(
                  "%s: the reader is not a holder", what));
      expect_true(entry.holders[0] == (ops[index] != OP_READ_UNIQUE), $sformatf(
                  "%s: holder bit of core 0 is %0d", what, entry.holders[0]));
      expect_row_repaired(line, way, what);
    end
  endtask

  // Readers that meet the refetch merge onto it or wait, and memory is read once
  task automatic test_refetch_merge();
    line_addr_t line;
    int way;
    int reads[$];
    int unsigned reads_before;
    u_mem.latency_min = 80;
    u_mem.latency_max = 80;
    line = line_at(12'h1C5, 51);
    clean_resident(line, way);
    if (way < 0) return;
    model.drop_clean(0, line);
    break_word(line, way, 6);
    reads_before = count_of(model.ar_count, line);
    reads.push_back(model.issue(1, OP_READ_SHARED, line));
    wait_granted(reads[0]);
    cycles(20);
    expect_true(count_of(model.ar_count, line) == reads_before + 1, "refetch did not start");
    reads.push_back(model.issue(0, OP_READ_NOSNOOP, line));
    if (NUM_CORES > 2) reads.push_back(model.issue(2, OP_READ_UNIQUE, line));
    foreach (reads[index]) begin
      wait_done(reads[index]);
      expect_true(!model.requests[reads[index]].error, $sformatf(
                  "read %0d around the refetch answered SLVERR", index));
    end
    expect_true(count_of(model.ar_count, line) == reads_before + 1, $sformatf(
                "%0d memory reads of the line for one refetch",
                count_of(model.ar_count, line) - reads_before));
    expect_row_repaired(line, model.find_way(line), "refetch with merged readers");
  endtask

  // An owner that passes dirty data replaces the failed copy, so nothing is refetched
  task automatic test_refetch_owner_data();
    line_addr_t line;
    int way;
    int id;
    int unsigned reads_before;
    line = line_at(12'h1C6, 52);
    run(0, OP_READ_UNIQUE, line, id);
    run_store(0, line);
    way = model.find_way(line);
    expect_true(way >= 0 && !model.tag_entry(line).dirty, "owned line not clean in the L2");
    if (way < 0) return;
    break_word(line, way, 0);
    reads_before = count_of(model.ar_count, line);
    run(other(0), OP_READ_SHARED, line, id);
    expect_true(!model.requests[id].error, "read served by the owner answered SLVERR");
    expect_true(count_of(model.ar_count, line) == reads_before,
                "line refetched although the owner had it");
    expect_row_repaired(line, way, "owner data over a failed copy");
  endtask

  // Partial writes into the failed word of a clean line wait for the refetch, then merge
  task automatic test_refetch_partial_write();
    line_addr_t line;
    line_strb_t strb;
    l1_line_t l1;
    int way;
    int id;
    int unsigned reads_before;

    // WriteNoSnoop from a core that does not hold the line
    line = line_at(12'h1C7, 53);
    clean_resident(line, way);
    if (way < 0) return;
    model.drop_clean(0, line);
    break_word(line, way, 3);
    reads_before = count_of(model.ar_count, line);
    strb = line_strb_t'(64'h0F) << (8 * 3 + 2);
    id = model.issue(other(0), OP_WRITE_NOSNOOP, line, strb, model.rng.line());
    wait_done(id);
    expect_true(!model.requests[id].error, "WriteNoSnoop into the failed word answered SLVERR");
    expect_true(count_of(model.ar_count, line) == reads_before + 1, "WriteNoSnoop did not refetch");
    expect_row_repaired(line, model.find_way(line), "WriteNoSnoop after a refetch");
    run(other(0, 2), OP_READ_SHARED, line, id);

    // Partial WriteBack from the owner, whose line is clean in the L2
    line = line_at(12'h1C8, 54);
    run(0, OP_READ_UNIQUE, line, id);
    way = model.find_way(line);
    if (way < 0) return;
    model.refetch_lines[line] = 1'b1;
    strb = line_strb_t'(64'h3C) << (8 * 5);
    model.store(0, line, model.rng.line(), strb);
    break_word(line, way, 5);
    reads_before = count_of(model.ar_count, line);
    l1 = model.l1_line(0, line);
    id = model.issue(0, OP_WRITE_BACK, line, strb, l1.data);
    wait_done(id);
    expect_true(!model.requests[id].error,
                "partial WriteBack into the failed word answered SLVERR");
    expect_true(count_of(model.ar_count, line) == reads_before + 1,
                "partial WriteBack did not refetch");
    expect_true(model.tag_entry(line).dirty, "WriteBack did not leave the line L2-dirty");
    expect_row_repaired(line, model.find_way(line), "partial WriteBack after a refetch");
  endtask

  // Writes of whole words that leave the failed word of a clean line alone still find it,
  // so the line is refetched before the write makes it dirty
  task automatic test_refetch_sparse_write();
    line_addr_t line;
    line_strb_t strb;
    l1_line_t l1;
    int way;
    int id;
    int unsigned reads_before;

    // WriteNoSnoop of every word but the failed one
    line = line_at(12'h1CC, 58);
    clean_resident(line, way);
    if (way < 0) return;
    model.drop_clean(0, line);
    break_word(line, way, 4);
    reads_before = count_of(model.ar_count, line);
    strb = ~(line_strb_t'(8'hFF) << (8 * 4));
    id = model.issue(other(0), OP_WRITE_NOSNOOP, line, strb, model.rng.line());
    wait_done(id);
    expect_true(!model.requests[id].error, "whole-word WriteNoSnoop answered SLVERR");
    expect_true(model.requests[id].nacks >= 1,
                "whole-word WriteNoSnoop was not held back for the refetch");
    expect_true(count_of(model.ar_count, line) == reads_before + 1,
                "whole-word WriteNoSnoop did not refetch");
    expect_true(model.find_way(line) == way, "whole-word WriteNoSnoop moved the line");
    expect_row_repaired(line, way, "whole-word WriteNoSnoop after a refetch");
    run(other(0, 2), OP_READ_SHARED, line, id);
    expect_true(!model.requests[id].error, "read after the whole-word WriteNoSnoop failed");

    // WriteBack of two whole words by the owner, whose line is clean in the L2
    line = line_at(12'h1CD, 59);
    run(0, OP_READ_UNIQUE, line, id);
    way = model.find_way(line);
    expect_true(way >= 0 && !model.tag_entry(line).dirty, "owned line not clean in the L2");
    if (way < 0) return;
    model.refetch_lines[line] = 1'b1;
    strb = line_strb_t'(16'hFFFF) << (8 * 1);
    model.store(0, line, model.rng.line(), strb);
    break_word(line, way, 6);
    reads_before = count_of(model.ar_count, line);
    l1 = model.l1_line(0, line);
    id = model.issue(0, OP_WRITE_BACK, line, strb, l1.data);
    wait_done(id);
    expect_true(!model.requests[id].error, "whole-word WriteBack answered SLVERR");

    // The WriteBack may merge into the open refetch and be answered before its fill
    drain();
    expect_true(count_of(model.ar_count, line) == reads_before + 1,
                "whole-word WriteBack did not refetch");
    expect_true(model.tag_entry(line).dirty, "WriteBack did not leave the line L2-dirty");
    expect_row_repaired(line, model.find_way(line), "whole-word WriteBack after a refetch");
  endtask

  // A refetch whose memory read fails fails its readers and leaves the line in place, and
  // the next read refetches again
  task automatic test_refetch_mem_error();
    line_addr_t line;
    int way;
    int id;
    int unsigned reads_before;
    line = line_at(12'h1C9, 55);
    clean_resident(line, way);
    if (way < 0) return;
    break_word(line, way, 4);
    u_mem.forced_errors[line] = 1;
    reads_before = count_of(model.ar_count, line);
    id = model.issue(other(0), OP_READ_SHARED, line);
    model.may_fail[id] = 1'b1;
    wait_done(id);
    expect_true(model.requests[id].error, "read of a failed refetch answered OKAY");
    expect_true(count_of(model.ar_count, line) == reads_before + 1, "read did not refetch");
    expect_true(model.find_way(line) == way, "failed refetch moved or dropped the line");
    run(other(0, 2), OP_READ_SHARED, line, id);
    expect_true(!model.requests[id].error, "read after the failed refetch answered SLVERR");
    expect_true(count_of(model.ar_count, line) == reads_before + 2, "second read did not refetch");
    expect_row_repaired(line, way, "second refetch");
  endtask

  // The scrubber finds a failed clean line and refetches it with no request involved
  task automatic test_refetch_scrub();
    line_addr_t line;
    int way;
    int unsigned reads_before;
    int unsigned waited;
    tag_entry_t entry;
    line = line_at(12'h1CA, 1);
    clean_resident(line, way);
    if (way < 0) return;
    entry = model.tag_entry(line);
    break_word(line, way, 7);
    reads_before = count_of(model.ar_count, line);
    u_env.scrub_interval = 24'd16;
    u_env.scrub_enable = 1'b1;
    waited = 0;
    while (count_of(model.ar_count, line) == reads_before && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    expect_true(count_of(model.ar_count, line) == reads_before + 1,
                "scrubber did not refetch the line");
    cycles(200);
    u_env.scrub_enable = 1'b0;
    expect_true(model.tag_entry(line) == entry, "refetch changed the tag entry");
    expect_row_repaired(line, way, "scrub refetch");
  endtask

  // Scrub reads granted, with their cycles, and waiting scrub reads that the enable took
  // away
  longint unsigned scrub_cycle;
  longint unsigned scrub_reads[$];
  logic scrub_waiting;
  int unsigned scrub_withdrawals;

  always @(posedge clk) begin
    scrub_cycle <= scrub_cycle + 1;
    scrub_waiting <= rst_n && u_bank.u_scrubber.enable && u_bank.u_scrubber.req.valid
        && !u_bank.u_scrubber.req.by_line && !u_bank.u_scrubber.grant;
    if (scrub_waiting && !u_bank.u_scrubber.enable) scrub_withdrawals <= scrub_withdrawals + 1;
    if (rst_n && u_bank.u_scrubber.grant && !u_bank.u_scrubber.req.by_line) begin
      scrub_reads.push_back(scrub_cycle);
    end
  end

  task automatic wait_scrub_read(int unsigned limit = 2000);
    int unsigned count;
    int unsigned waited;
    count  = scrub_reads.size();
    waited = 0;
    while (scrub_reads.size() == count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (scrub_reads.size() == count) begin
      tb_error($sformatf("%s: no scrub read within %0d cycles", test_name, limit));
    end
  endtask

  // The interval changes between two scrub reads, and each gap is the interval that was
  // set at the read that opened it
  task automatic test_scrub_interval_change();
    int unsigned first;
    int unsigned expected[4];
    u_env.scrub_interval = 24'd16;
    cycles(1);
    u_env.scrub_enable = 1'b1;
    wait_scrub_read();
    wait_scrub_read();
    first = scrub_reads.size() - 1;
    cycles(5);
    u_env.scrub_interval = 24'd103;
    wait_scrub_read();
    wait_scrub_read();
    cycles(5);
    u_env.scrub_interval = 24'd16;
    wait_scrub_read();
    wait_scrub_read();
    u_env.scrub_enable = 1'b0;
    expected = '{16, 103, 103, 16};
    for (int unsigned gap = 0; gap < 4; gap++) begin
      if (first + gap + 1 >= scrub_reads.size()) break;
      expect_true(scrub_reads[first+gap+1] - scrub_reads[first+gap] == expected[gap],
                  $sformatf("scrub reads %0d cycles apart, expected %0d",
                            scrub_reads[first+gap+1] - scrub_reads[first+gap], expected[gap]));
    end
    expect_true(scrub_reads.size() >= first + 5, "fewer scrub reads than expected");
  endtask

  // Traffic on three sets while the scrubber is switched on and off every few tens of
  // cycles. A scrub read that waits for the arbiter is often taken away by the enable.
  bit scrub_toggling;

  task automatic test_scrub_enable_toggle();
    int unsigned reads_before;
    setup_random(3, 6, 3000);
    u_env.scrub_interval = 24'd16;
    reads_before = scrub_reads.size();
    scrub_withdrawals = 0;
    scrub_toggling = 1'b1;
    fork
      begin
        run_random(200000);
        scrub_toggling = 1'b0;
      end
      begin
        int unsigned on_cycles;
        while (scrub_toggling) begin
          u_env.scrub_enable = 1'b1;
          on_cycles = 20 + model.rng.below(40);

          // Periods of even length end as soon as a scrub read waits
          for (int unsigned cycle = 0; cycle < on_cycles; cycle++) begin
            @(negedge clk);
            if (on_cycles % 2 == 0 && u_bank.u_scrubber.req.valid
                && !u_bank.u_scrubber.req.by_line && !u_bank.u_scrubber.grant) begin
              @(negedge clk);
              break;
            end
          end
          u_env.scrub_enable = 1'b0;
          repeat (1 + model.rng.below(30)) @(negedge clk);
        end
      end
    join
    u_env.scrub_enable = 1'b0;
    expect_true(scrub_reads.size() > reads_before + 20, $sformatf(
                "only %0d scrub reads", scrub_reads.size() - reads_before));
    expect_true(scrub_withdrawals >= 3, $sformatf(
                "the enable took away %0d waiting scrub reads", scrub_withdrawals));
    $display("MEASURE scrub_enable_toggle reads=%0d withdrawals=%0d",
             scrub_reads.size() - reads_before, scrub_withdrawals);
  endtask

  // Refetches that took over a line reserved for a waiter
  longint unsigned refetch_takeovers;

  always @(posedge clk) begin
    if (!rst_n) refetch_takeovers <= 0;
    else if (u_bank.mshr_cmd.cmd == fl2_bank_pkg::MCMD_ALLOC && u_bank.mshr_cmd.alloc.refetch
             && u_bank.mshr_cmd.alloc.takeover)
      refetch_takeovers <= refetch_takeovers + 1;
  end

  // Reads wait behind a clean of a dirty line whose row fails after its copy for memory
  // was taken. Each woken read finds the failure and hands the line to the next waiter,
  // so the refetch has to take the reserved line over.
  task automatic test_refetch_reserved();
    line_addr_t line;
    int way;
    int id;
    int clean;
    int reads[$];
    longint unsigned takeovers_before;
    u_mem.latency_min = 100;
    u_mem.latency_max = 100;
    line = line_at(12'h1CB, 57);
    run(0, OP_READ_UNIQUE, line, id);
    run_store(0, line);
    run_write_back(0, line, OP_WRITE_BACK, id);
    way = model.find_way(line);
    expect_true(way >= 0 && model.tag_entry(line).dirty, "line not L2-dirty after its WriteBack");
    if (way < 0) return;
    model.refetch_lines[line] = 1'b1;
    takeovers_before = refetch_takeovers;

    clean = model.issue(0, OP_CLEAN_SHARED, line);
    wait_granted(clean);
    cycles(30);
    for (int unsigned core = 1; core < NUM_CORES; core++) begin
      reads.push_back(model.issue(core, OP_READ_SHARED, line));
    end
    cycles(10);
    break_word(line, way, 1);
    wait_done(clean);
    expect_true(!model.requests[clean].error, "CleanShared answered SLVERR");
    foreach (reads[index]) begin
      wait_done(reads[index]);
      expect_true(!model.requests[reads[index]].error, $sformatf(
                  "waiting read %0d answered SLVERR", index));
    end
    if (NUM_CORES > 2) begin
      expect_true(refetch_takeovers > takeovers_before, "no refetch took over a reserved line");
    end
    expect_row_repaired(line, model.find_way(line), "refetch behind waiting reads");
  endtask

  // Refetches turned back at P2 because their line was held
  longint unsigned refetch_turned_back;

  always @(posedge clk) begin
    if (!rst_n) refetch_turned_back <= 0;
    else if (u_bank.refetch_p2 && u_bank.p2_walk_revisit)
      refetch_turned_back <= refetch_turned_back + 1;
  end

  // A ReadShared and a ReadUnique from two cores reach an unheld clean line with a failed
  // word a few cycles apart. The first read to find the failure makes its core a holder,
  // so the ReadUnique has to invalidate a core that holds nothing yet.
  task automatic test_refetch_race();
    line_addr_t line;
    int way;
    int id;
    int reader;
    int writer;
    int unsigned reads_before;
    int unsigned raced;
    longint unsigned turned_back_before;
    string what;
    u_mem.latency_min = 30;
    u_mem.latency_max = 50;
    raced = 0;
    for (int unsigned gap = 0; gap < 6; gap++) begin
      line = line_at(12'h1D0 + gap, 60 + gap);
      what = $sformatf("ReadShared against ReadUnique %0d cycles later, line %h", gap, line);
      clean_resident(line, way);
      if (way < 0) continue;
      run(0, OP_EVICT, line, id);
      expect_true(model.tag_entry(line).holders == '0, $sformatf("%s: line still held", what));
      break_word(line, way, gap % WORDS_PER_LINE);
      reads_before = count_of(model.ar_count, line);
      turned_back_before = refetch_turned_back;

      reader = model.issue(1, OP_READ_SHARED, line);
      cycles(gap);
      writer = model.issue(0, OP_READ_UNIQUE, line);
      wait_done(reader);
      wait_done(writer);
      expect_true(!model.requests[reader].error, $sformatf("%s: ReadShared answered SLVERR", what));
      expect_true(!model.requests[writer].error, $sformatf("%s: ReadUnique answered SLVERR", what));
      expect_true(model.requests[reader].nacks + model.requests[writer].nacks >= 1, $sformatf(
                  "%s: neither read was held back for the refetch", what));
      expect_true(count_of(model.ar_count, line) == reads_before + 1, $sformatf(
                  "%s: %0d memory reads of the line, one refetch expected", what,
                  count_of(model.ar_count, line) - reads_before));
      expect_true(model.find_way(line) == way, $sformatf("%s: the line moved", what));
      expect_row_repaired(line, way, what);

      // The race: the ReadUnique invalidated the reader and held the line against the refetch
      if (snoops_to(1, line, ACSNOOP_CLEAN_INVALID) > 0 &&
          refetch_turned_back > turned_back_before) begin
        raced++;
      end
      $display("%s: refetch turned back %0d times, NACKs %0d and %0d", what,
               refetch_turned_back - turned_back_before, model.requests[reader].nacks,
               model.requests[writer].nacks);
      drain();
    end
    expect_true(raced > 0, "the ReadUnique never held the line against the refetch");
  endtask

  // A whole-word WriteBack from the owner reaches its clean line while a ReadShared of
  // another core holds it and waits for that write. The write must read the line first,
  // so the failed word it leaves alone is refetched before the line turns dirty.
  task automatic test_refetch_busy_write();
    line_addr_t line;
    line_strb_t strb;
    line_data_t expected;
    l1_line_t l1;
    int way;
    int id;
    int write;
    int read;
    int snoop;
    int unsigned reads_before;
    longint unsigned refills_before;
    line = line_at(12'h1E1, 21);
    run(0, OP_READ_UNIQUE, line, id);
    way = model.find_way(line);
    expect_true(way >= 0 && !model.tag_entry(line).dirty, "owned line not clean in the L2");
    if (way < 0) return;
    model.refetch_lines[line] = 1'b1;
    strb = line_strb_t'(16'hFFFF) << (8 * 1);
    model.store(0, line, model.rng.line(), strb);
    break_word(line, way, 6);
    reads_before = count_of(model.ar_count, line);
    refills_before = merge_refills;

    l1 = model.l1_line(0, line);
    expected = merge_bytes(memory_read(line), l1.data, strb);
    write = model.issue(0, OP_WRITE_BACK, line, strb, l1.data, 1'b1);
    read = model.issue(1, OP_READ_SHARED, line);
    wait_snoop(0, line);
    cycles(40);
    snoop = last_snoop(0, line);
    expect_true(
        model.snoop_log[snoop].write_pending && !model.snoop_log[snoop].resp[CR_DATA_TRANSFER],
        "snoop of the owner did not cross its WriteBack");
    expect_true(model.requests[read].phase != REQ_DONE, "ReadShared did not wait for the write");
    model.release_request(write);
    wait_done(write);
    wait_done(read);
    drain();
    expect_true(!model.requests[write].error,
                "whole-word WriteBack into a busy line answered SLVERR");
    expect_true(!model.requests[read].error,
                "ReadShared waiting for the WriteBack answered SLVERR");
    expect_true(merge_refills == refills_before + 1,
                "the ReadShared did not read the line from memory for the write");
    expect_true(count_of(model.ar_count, line) == reads_before + 1, $sformatf(
                "%0d memory reads of the line, one refetch expected",
                count_of(model.ar_count, line) - reads_before));
    expect_clean_report(line, "whole-word WriteBack into a busy line");
    expect_true(model.requests[read].rsp_data == expected,
                "ReadShared did not return the written words over the memory data");
    expect_true(model.find_way(line) == way, "the line moved");
    expect_true(model.tag_entry(line).dirty, "WriteBack did not leave the line L2-dirty");
    expect_true(model.read_data_row(model.line_set(line), way) == expected,
                "the row does not hold the written words over the memory data");
  endtask

  // A WriteBack of a few bytes of one word, from the owner of a clean line whose merge read
  // finds a failed word while nothing else holds the line. The write is repeated after a
  // refetch and its bytes land over the memory data.
  task automatic test_refetch_partial_free();
    line_addr_t line;
    line_strb_t strb;
    line_data_t expected;
    l1_line_t l1;
    int way;
    int id;
    int write;
    int unsigned written_word;
    int unsigned failed_word;
    int unsigned reads_before;
    string what;
    for (int unsigned round = 0; round < 2; round++) begin
      line = line_at(12'h1E2 + round, 22 + round);
      written_word = 2 + round;
      failed_word = (round == 0) ? written_word : 7;
      what = $sformatf("bytes 2 to 5 of word %0d written, word %0d failed, line %h",
                       written_word, failed_word, line);
      run(0, OP_READ_UNIQUE, line, id);
      way = model.find_way(line);
      expect_true(way >= 0 && !model.tag_entry(line).dirty, $sformatf(
                  "%s: owned line not clean in the L2", what));
      if (way < 0) continue;
      model.refetch_lines[line] = 1'b1;
      strb = line_strb_t'(8'h3C) << (8 * written_word);
      model.store(0, line, model.rng.line(), strb);
      break_word(line, way, failed_word);
      reads_before = count_of(model.ar_count, line);

      l1 = model.l1_line(0, line);
      expected = merge_bytes(memory_read(line), l1.data, strb);
      write = model.issue(0, OP_WRITE_BACK, line, strb, l1.data);
      wait_done(write);
      drain();
      expect_true(!model.requests[write].error, $sformatf("%s: WriteBack answered SLVERR", what));
      expect_true(model.requests[write].nacks >= 1, $sformatf(
                  "%s: the WriteBack was not held back for the refetch", what));
      expect_true(count_of(model.ar_count, line) == reads_before + 1, $sformatf(
                  "%s: %0d memory reads of the line, one refetch expected", what,
                  count_of(model.ar_count, line) - reads_before));
      expect_clean_report(line, what);
      expect_true(model.find_way(line) == way, $sformatf("%s: the line moved", what));
      expect_true(model.tag_entry(line).dirty, $sformatf("%s: the line is not L2-dirty", what));
      expect_true(model.read_data_row(model.line_set(line), way) == expected, $sformatf(
                  "%s: the row does not hold the written bytes over the memory data", what));
      run(1, OP_READ_NOSNOOP, line, id);
      expect_true(!model.requests[id].error && model.requests[id].rsp_data == expected,
                  $sformatf("%s: a later read did not return the written bytes", what));
    end
  endtask

  // The same partial WriteBack while another core's request holds the line and its snoop of
  // the writer waits for the write: a ReadShared, a ReadUnique that invalidates the writer
  // and a CleanShared. The holder reads the line from memory, and the write's bytes go over
  // that copy before the holder goes on.
  task automatic test_refetch_partial_busy();
    line_addr_t line;
    line_strb_t strb;
    line_data_t expected;
    l1_line_t l1;
    op_e holder_op;
    int way;
    int id;
    int write;
    int holder;
    int snoop;
    int unsigned written_word;
    int unsigned failed_word;
    int unsigned reads_before;
    longint unsigned refills_before;
    string what;
    for (int unsigned round = 0; round < 4; round++) begin
      unique case (round)
        1: holder_op = OP_READ_UNIQUE;
        2: holder_op = OP_CLEAN_SHARED;
        default: holder_op = OP_READ_SHARED;
      endcase
      line = line_at(12'h1E4 + round, 24 + round);
      written_word = 1 + round;
      failed_word = (round == 3) ? 6 : written_word;
      what = $sformatf("%s holds line %h, bytes 3 and 4 of word %0d written, word %0d failed",
                       holder_op.name(), line, written_word, failed_word);
      run(0, OP_READ_UNIQUE, line, id);
      way = model.find_way(line);
      expect_true(way >= 0 && !model.tag_entry(line).dirty, $sformatf(
                  "%s: owned line not clean in the L2", what));
      if (way < 0) continue;
      model.refetch_lines[line] = 1'b1;
      strb = line_strb_t'(8'h18) << (8 * written_word);
      model.store(0, line, model.rng.line(), strb);
      break_word(line, way, failed_word);
      reads_before = count_of(model.ar_count, line);
      refills_before = merge_refills;

      l1 = model.l1_line(0, line);
      expected = merge_bytes(memory_read(line), l1.data, strb);
      write = model.issue(0, OP_WRITE_BACK, line, strb, l1.data, 1'b1);
      holder = model.issue(1, holder_op, line);
      wait_snoop(0, line);
      cycles(40);
      snoop = last_snoop(0, line);
      expect_true(model.snoop_log[snoop].write_pending &&
                  !model.snoop_log[snoop].resp[CR_DATA_TRANSFER], $sformatf(
                  "%s: the snoop of the owner did not cross its WriteBack", what));
      expect_true(model.requests[holder].phase != REQ_DONE, $sformatf(
                  "%s: the holder did not wait for the write", what));
      model.release_request(write);
      wait_done(write);
      wait_done(holder);
      drain();
      expect_true(!model.requests[write].error, $sformatf("%s: WriteBack answered SLVERR", what));
      expect_true(!model.requests[holder].error, $sformatf("%s: holder answered SLVERR", what));
      expect_true(merge_refills == refills_before + 1, $sformatf(
                  "%s: the holder did not read the line from memory for the write", what));
      expect_true(count_of(model.ar_count, line) == reads_before + 1, $sformatf(
                  "%s: %0d memory reads of the line, one expected", what,
                  count_of(model.ar_count, line) - reads_before));
      expect_clean_report(line, what);
      if (holder_op == OP_CLEAN_SHARED) begin
        expect_true(memory_read(line) == expected, $sformatf(
                    "%s: memory does not hold the written bytes after the clean", what));
      end else begin
        expect_true(model.requests[holder].rsp_data == expected, $sformatf(
                    "%s: the holder did not get the written bytes over the memory data", what));
      end
      expect_true(model.find_way(line) == way, $sformatf("%s: the line moved", what));
      expect_true(model.read_data_row(model.line_set(line), way) == expected, $sformatf(
                  "%s: the row does not hold the written bytes over the memory data", what));
    end
  endtask

  // The memory read that a holder makes for a merged write fails. The write is answered
  // OKAY but writes nothing, so its bytes are lost and its line goes on the lost-line list.
  // The holder reads the failed copy, is repeated behind the refetch that this read starts,
  // and then fails like every later read of the line.
  task automatic test_refetch_busy_mem_error();
    line_addr_t line;
    line_strb_t strb;
    l1_line_t l1;
    int way;
    int id;
    int write;
    int holder;
    int read;
    int unsigned reads_before;
    longint unsigned refills_before;
    line = line_at(12'h1E8, 28);
    run(0, OP_READ_UNIQUE, line, id);
    way = model.find_way(line);
    expect_true(way >= 0 && !model.tag_entry(line).dirty, "owned line not clean in the L2");
    if (way < 0) return;
    model.refetch_lines[line] = 1'b1;
    strb = line_strb_t'(8'h18) << (8 * 5);
    model.store(0, line, model.rng.line(), strb);
    break_word(line, way, 5);
    u_mem.forced_errors[line] = 1;
    reads_before = count_of(model.ar_count, line);
    refills_before = merge_refills;

    l1 = model.l1_line(0, line);
    write = model.issue(0, OP_WRITE_BACK, line, strb, l1.data, 1'b1);
    holder = model.issue(1, OP_READ_SHARED, line);
    model.may_fail[holder] = 1'b1;
    wait_snoop(0, line);
    cycles(40);
    expect_true(model.requests[holder].phase != REQ_DONE, "the holder did not wait for the write");
    expect_true(!lost_listed(line), "the line was listed before the write merged");
    model.release_request(write);
    wait_done(write);
    expect_true(model.requests[holder].phase != REQ_DONE,
                "the holder was answered before the write");
    model.shadow_push(line, memory_read(line), 1'b1);
    wait_done(holder);
    drain();
    expect_true(merge_refills == refills_before + 1,
                "the holder did not read the line from memory for the write");
    expect_true(reports_of(ERR_MEM_READ, line) == 1, $sformatf(
                "%0d memory read errors reported, one expected", reports_of(ERR_MEM_READ, line)));
    expect_true(!model.requests[write].error, "WriteBack over a failed memory read answered SLVERR");
    expect_true(lost_listed(line), "the line of the lost WriteBack is not on the lost-line list");
    expect_true(model.requests[holder].error, "the holder was answered OKAY from the lost line");
    expect_true(model.requests[holder].nacks >= 1,
                "the holder was not repeated after reading the failed copy");
    expect_true(count_of(model.ar_count, line) == reads_before + 2, $sformatf(
                "%0d memory reads of the line, the failed one and a refetch expected",
                count_of(model.ar_count, line) - reads_before));
    // The merge read and the holder's own read after the failed memory read
    expect_true(reports_of(ERR_DOUBLE_CLEAN, line) == 2, $sformatf(
                "%0d reports of the failed clean line, two expected",
                reports_of(ERR_DOUBLE_CLEAN, line)));
    expect_true(reports_of(ERR_DOUBLE_DIRTY, line) == 0,
                "the failure was reported as one of a dirty line");
    expect_true(model.find_way(line) == way, "the line moved");
    expect_row_repaired(line, way, "refetch after the failed memory read");

    // The refetched line holds memory's old data, and reads keep failing while it is listed
    for (int unsigned attempt = 0; attempt < 2; attempt++) begin
      read = model.issue(other(0, attempt + 1), OP_READ_NOSNOOP, line);
      model.may_fail[read] = 1'b1;
      wait_done(read);
      expect_true(model.requests[read].error, $sformatf(
                  "read %0d of the listed line answered OKAY", attempt));
    end
    expect_true(count_of(model.ar_count, line) == reads_before + 2,
                "a read of the listed line went to memory");
  endtask

  // A ReadShared takes snoop data from the owner, which keeps the line SharedDirty and then
  // writes back a few bytes while the ReadShared still holds the line. The write's merge
  // read finds the failed word of the clean L2 copy, and the snoop data already in the
  // holder's line buffer takes the place of a memory read.
  task automatic test_refetch_partial_snoop_data();
    line_addr_t line;
    line_strb_t strb;
    l1_line_t l1;
    int way;
    int id;
    int write;
    int holder;
    int snoop;
    int unsigned reads_before;
    int unsigned hits;
    longint unsigned refills_before;
    string what;
    model.keep_shared_dirty = 1'b1;
    hits = 0;
    for (int unsigned round = 0; round < 8; round++) begin
      line = line_at(12'h1F0 + round, 40 + round);
      what = $sformatf("round %0d, line %h", round, line);
      run(0, OP_READ_UNIQUE, line, id);
      way = model.find_way(line);
      expect_true(way >= 0 && !model.tag_entry(line).dirty, $sformatf(
                  "%s: owned line not clean in the L2", what));
      if (way < 0) continue;
      model.refetch_lines[line] = 1'b1;
      strb = line_strb_t'(8'h0F) << (8 * 3);
      model.store(0, line, model.rng.line(), strb);
      break_word(line, way, 3);
      reads_before = count_of(model.ar_count, line);
      refills_before = merge_refills;

      holder = model.issue(1, OP_READ_SHARED, line);
      wait_snoop(0, line);
      snoop = last_snoop(0, line);
      while (model.snoop_log[snoop].resp == '0 && model.requests[holder].phase != REQ_DONE) begin
        @(posedge clk);
      end
      cycles(round % 4);
      l1 = model.l1_line(0, line);
      write = model.issue(0, OP_WRITE_BACK, line, strb, l1.data);
      wait_done(write);
      wait_done(holder);
      drain();
      expect_true(!model.requests[write].error, $sformatf("%s: WriteBack answered SLVERR", what));
      expect_true(!model.requests[holder].error, $sformatf("%s: ReadShared answered SLVERR",
                                                            what));
      expect_true(count_of(model.ar_count, line) == reads_before, $sformatf(
                  "%s: the line was read from memory although the owner passed its data", what));
      expect_true(reports_of(ERR_DOUBLE_DIRTY, line) == 0, $sformatf(
                  "%s: the failure was reported as one of a dirty line", what));
      expect_row_repaired(line, model.find_way(line), what);
      if (merge_refills > refills_before) begin
        hits++;
        expect_clean_report(line, what);
        $display("%s: the write merged over the snoop data", what);
      end else begin
        // The snoop data replaced the failed row before anything read it
        expect_true(reports_of(ERR_DOUBLE_CLEAN, line) == 0, $sformatf(
                    "%s: a failure was reported although the snoop data replaced the row", what));
        $display("%s: the write merged after the ReadShared", what);
      end
    end
    expect_true(hits > 0, "no write merged over the snoop data of a holder");
    model.keep_shared_dirty = 1'b0;
  endtask

  // Writes that merged into the write-back entry of an eviction
  longint unsigned victim_merges;

  always @(posedge clk) begin
    if (!rst_n) victim_merges <= 0;
    else if (u_bank.mshr_cmd.cmd == fl2_bank_pkg::MCMD_WROTE && u_bank.mshr_cmd.victim_write)
      victim_merges <= victim_merges + 1;
  end

  // A port request found no write-back entry left for it in P1, counted per port
  int unsigned entry_refusals[NUM_CORES];
  line_addr_t refusal_line[NUM_CORES] = '{default: '1};

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_refusals <= '{default: 0};
    end else if (u_bank.p1_valid && u_bank.p1_op.pass == fl2_bank_pkg::PASS_PORT &&
                 u_bank.p1_op.line == refusal_line[u_bank.p1_op.port] &&
                 u_bank.wb_free <= u_bank.u_pipeline.p2_alloc_wb &&
                 u_bank.mshr_free > u_bank.u_pipeline.p2_alloc_mshr + 1) begin
      entry_refusals[u_bank.p1_op.port] <= entry_refusals[u_bank.p1_op.port] + 1;
    end
  end

  // Every write-back entry is held by an eviction whose owner has a WriteBack of the victim
  // waiting behind a CleanShared in its port's request register, and the CleanShared needs
  // an entry. Each eviction holds an MSHR as well, and a port request needs two free, so
  // where MSHRs are short the remaining entries are held by victims whose memory write
  // the memory does not answer until the end.
  task automatic test_held_request_writeback();
    localparam int unsigned EVICTIONS = (WB_ENTRIES < NUM_MSHRS - 2) ? WB_ENTRIES : NUM_MSHRS - 2;
    localparam int unsigned WAY = 3;
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t victim[EVICTIONS];
    line_addr_t miss[EVICTIONS];
    line_addr_t held[WB_ENTRIES];
    line_addr_t cleaned[2];
    int write[EVICTIONS];
    int read[EVICTIONS];
    int clean[2];
    int id;
    int snoop;
    int unsigned owner;
    longint released;
    masks = all_ways();
    for (int unsigned core = 0; core < NUM_CORES; core++) masks[core] = one_way(WAY);
    commit(masks);

    // Lines for the CleanShareds, L2-dirty with no L1 copy
    for (int unsigned core = 0; core < 2; core++) begin
      cleaned[core] = line_at(12'h3C0 + core, 54 + core);
      run(core, OP_READ_UNIQUE, cleaned[core], id);
      run_store(core, cleaned[core]);
      run_write_back(core, cleaned[core], OP_WRITE_BACK, id);
      expect_true(model.tag_entry(cleaned[core]).dirty, $sformatf(
                  "line %h not L2-dirty after its WriteBack", cleaned[core]));
    end

    // Entries held by dirty victims whose memory write gets no B
    for (int unsigned index = EVICTIONS; index < WB_ENTRIES; index++) begin
      held[index] = line_at(12'h3D0 + index, 56 + index);
      run(0, OP_READ_UNIQUE, held[index], id);
      run_store(0, held[index]);
      run_write_back(0, held[index], OP_WRITE_BACK, id);
      u_mem.held_writes[held[index]] = 1'b1;
      run(1, OP_READ_SHARED, line_at(12'h3E0 + index, 56 + index), id);
      expect_true(model.find_way(held[index]) < 0, $sformatf(
                  "dirty line %h not evicted", held[index]));
    end

    // Evictions that wait for their owners' WriteBacks, which the cores keep back for now
    for (int unsigned index = 0; index < EVICTIONS; index++) begin
      owner = index % 2;
      victim[index] = line_at(12'h3A0 + index, 40 + index);
      miss[index] = line_at(12'h3B0 + index, 40 + index);
      run(owner, OP_READ_UNIQUE, victim[index], id);
      run_store(owner, victim[index]);
      write[index] = model.issue_write_back(owner, victim[index], OP_WRITE_BACK, 0, 1'b1);
      read[index] = model.issue(owner, OP_READ_SHARED, miss[index]);
      expect_true(write[index] >= 0 && read[index] >= 0, $sformatf(
                  "eviction %0d: requests not created", index));
      wait_snoop(owner, victim[index]);
    end
    cycles(40);
    for (int unsigned index = 0; index < EVICTIONS; index++) begin
      snoop = last_snoop(index % 2, victim[index]);
      expect_true(snoop >= 0 && model.snoop_log[snoop].write_pending &&
                  !model.snoop_log[snoop].resp[CR_DATA_TRANSFER], $sformatf(
                  "eviction %0d: the back-invalidation did not cross the WriteBack", index));
      expect_true(model.requests[read[index]].phase != REQ_DONE, $sformatf(
                  "eviction %0d did not wait for its WriteBack", index));
    end
    expect_true(u_bank.wb_free == 0, $sformatf(
                "%0d write-back entries still free", u_bank.wb_free));

    // The CleanShareds take the request registers, and then the WriteBacks are let go
    for (int unsigned core = 0; core < 2; core++) begin
      refusal_line[core] = cleaned[core];
      clean[core] = model.issue(core, OP_CLEAN_SHARED, cleaned[core]);
    end
    for (int unsigned core = 0; core < 2; core++) begin
      id = 0;
      while (model.requests[clean[core]].presented < 0 && id < 200) begin
        @(posedge clk);
        id++;
      end
      expect_true(model.requests[clean[core]].presented >= 0, $sformatf(
                  "CleanShared of core %0d never presented", core));
    end
    for (int unsigned index = 0; index < EVICTIONS; index++) model.release_request(write[index]);
    released = model.cycle;

    // Everything ends while the held entries still wait for their B
    for (int unsigned core = 0; core < 2; core++) wait_done(clean[core], 3000);
    for (int unsigned index = 0; index < EVICTIONS; index++) begin
      wait_done(write[index], 3000);
      wait_done(read[index], 3000);
    end
    for (int unsigned core = 0; core < 2; core++) begin
      expect_true(entry_refusals[core] > 0 && model.requests[clean[core]].nacks > 0, $sformatf(
                  "CleanShared of core %0d never found the entries taken in P1", core));
      expect_true(!model.requests[clean[core]].error, $sformatf(
                  "CleanShared of core %0d answered SLVERR", core));
      refusal_line[core] = '1;
    end
    for (int unsigned index = 0; index < EVICTIONS; index++) begin
      expect_true(model.requests[write[index]].first_granted >
                  model.requests[clean[index % 2]].first_granted, $sformatf(
                  "WriteBack %0d was granted before the CleanShared of its port", index));
    end
    $display("MEASURE held_request_writeback evictions=%0d held_b=%0d done_after=%0d",
             EVICTIONS, WB_ENTRIES - EVICTIONS, model.cycle - released);

    for (int unsigned index = EVICTIONS; index < WB_ENTRIES; index++) begin
      u_mem.held_writes.delete(held[index]);
    end
    drain();
    for (int unsigned index = 0; index < EVICTIONS; index++) begin
      expect_true(memory_image.exists(victim[index]) &&
                  memory_image[victim[index]] == model.shadow_value(victim[index]), $sformatf(
                  "memory lacks the WriteBack of victim %h", victim[index]));
    end
    commit(all_ways());
  endtask

  // Cycles in which a clean step gave the staging register up
  int unsigned stage_unloads;

  always @(posedge clk) begin
    if (!rst_n) stage_unloads <= 0;
    else if (u_bank.u_mshr.stage_unload) stage_unloads <= stage_unloads + 1;
  end

  // The same hold on the staging register. A CleanShared's snoop brings dirty data while
  // every write-back entry is held by an eviction waiting for a WriteBack, and each core
  // puts a partial WriteNoSnoop, which needs the staging register, in its request register
  // ahead of its WriteBacks. Then one entry is let go, the clean step is loaded, and a
  // ReadShared whose victim core 1 owns takes the entry for an eviction that waits for a
  // WriteBack as well, so two more partial writes find the clean step loaded without an
  // entry. Each core keeps a write buffer for them, so up to three WriteBacks per core
  // wait, and dirty victims whose B the memory keeps back hold the other entries.
  task automatic test_held_request_staging();
    localparam int unsigned WAITING = 2 * (WRITE_BUFS - 1);
    localparam int unsigned EVICTIONS = WAITING - 1;
    localparam int unsigned WAY = 5;
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t victim[WAITING];
    line_addr_t held[WB_ENTRIES];
    line_addr_t cleaned;
    line_addr_t written[4];
    int write[WAITING];
    int read[WAITING];
    int partial[4];
    int clean;
    int id;
    int snoop;
    int unsigned unloads;
    longint released;
    masks = all_ways();
    for (int unsigned core = 0; core < NUM_CORES; core++) masks[core] = one_way(WAY);
    commit(masks);

    // Core 1 owns the line of the CleanShared with dirty data, so the clean step has data
    // to stage, and the line of the last eviction
    cleaned = line_at(12'h4C0, 70);
    run(1, OP_READ_UNIQUE, cleaned, id);
    run_store(1, cleaned);
    victim[EVICTIONS] = line_at(12'h4A0 + EVICTIONS, 72 + EVICTIONS);
    run(1, OP_READ_UNIQUE, victim[EVICTIONS], id);
    run_store(1, victim[EVICTIONS]);

    for (int unsigned index = EVICTIONS; index < WB_ENTRIES; index++) begin
      held[index] = line_at(12'h4D0 + index, 80 + index);
      run(0, OP_READ_UNIQUE, held[index], id);
      run_store(0, held[index]);
      run_write_back(0, held[index], OP_WRITE_BACK, id);
      u_mem.held_writes[held[index]] = 1'b1;
      run(1, OP_READ_SHARED, line_at(12'h4E0 + index, 80 + index), id);
    end
    for (int unsigned index = 0; index < EVICTIONS; index++) begin
      victim[index] = line_at(12'h4A0 + index, 72 + index);
      run(index % 2, OP_READ_UNIQUE, victim[index], id);
      run_store(index % 2, victim[index]);
      write[index] = model.issue_write_back(index % 2, victim[index], OP_WRITE_BACK, 0, 1'b1);
      read[index] = model.issue(index % 2, OP_READ_SHARED, line_at(12'h4B0 + index, 72 + index));
      wait_snoop(index % 2, victim[index]);
    end
    cycles(40);
    expect_true(u_bank.wb_free == 0, $sformatf(
                "%0d write-back entries still free", u_bank.wb_free));

    // The clean step has dirty data to write and no entry for it
    clean = model.issue(0, OP_CLEAN_SHARED, cleaned);
    wait_snoop(1, cleaned);
    cycles(40);
    snoop = last_snoop(1, cleaned);
    expect_true(snoop >= 0 && model.snoop_log[snoop].resp[CR_DATA_TRANSFER],
                "the snoop of the CleanShared brought no data from core 1");
    expect_true(model.requests[clean].phase != REQ_DONE && u_bank.wb_free == 0,
                "the CleanShared did not wait for a write-back entry");

    // Partial writes while the clean step waits unloaded
    for (int unsigned core = 0; core < 2; core++) begin
      written[core] = line_at(12'h4F0 + core, 90 + core);
      partial[core] = model.issue(core, OP_WRITE_NOSNOOP, written[core], word_strobes(2),
                                  model.rng.line());
    end
    for (int unsigned core = 0; core < 2; core++) wait_done(partial[core], 1000);
    expect_true(u_bank.wb_free == 0 && model.requests[clean].phase != REQ_DONE,
                "an entry was freed before the first partial writes were done");

    // The last eviction is NACKed for want of an entry and takes the one let go, while
    // the clean step loads its line
    write[EVICTIONS] = model.issue_write_back(1, victim[EVICTIONS], OP_WRITE_BACK, 0, 1'b1);
    read[EVICTIONS] = model.issue(0, OP_READ_SHARED, line_at(12'h4B0 + EVICTIONS,
                                                             72 + EVICTIONS));
    cycles(20);
    expect_true(model.requests[read[EVICTIONS]].nacks > 0 && last_snoop(1, victim[EVICTIONS]) < 0,
                "the last eviction started without waiting for an entry");
    u_mem.held_writes.delete(held[EVICTIONS]);
    wait_snoop(1, victim[EVICTIONS]);
    cycles(40);
    expect_true(u_bank.u_mshr.stage_loaded && u_bank.wb_free == 0 &&
                model.requests[clean].phase != REQ_DONE,
                "the clean step did not hold the staging register without an entry");

    // Each partial write is granted while its port's WriteBacks are still kept back
    unloads = stage_unloads;
    for (int unsigned index = 2; index < 4; index++) begin
      written[index] = line_at(12'h4F0 + index, 90 + index);
      partial[index] = model.issue(index % 2, OP_WRITE_NOSNOOP, written[index], word_strobes(2),
                                   model.rng.line());
    end
    for (int unsigned index = 2; index < 4; index++) begin
      id = 0;
      while (model.requests[partial[index]].first_granted < 0 && id < 300) begin
        @(posedge clk);
        id++;
      end
      expect_true(model.requests[partial[index]].first_granted >= 0, $sformatf(
                  "partial write of core %0d not granted while the clean step waited",
                  index % 2));
    end
    expect_true(stage_unloads > unloads, "the clean step never gave up the staging register");
    expect_true(u_bank.wb_free == 0 && model.requests[clean].phase != REQ_DONE,
                "an entry was freed before the partial writes were granted");
    for (int unsigned index = 0; index < WAITING; index++) model.release_request(write[index]);
    released = model.cycle;

    for (int unsigned index = 2; index < 4; index++) wait_done(partial[index], 3000);
    wait_done(clean, 3000);
    for (int unsigned index = 0; index < WAITING; index++) begin
      wait_done(write[index], 3000);
      wait_done(read[index], 3000);
    end
    expect_true(!model.requests[clean].error, "CleanShared answered SLVERR");
    for (int unsigned index = 0; index < 4; index++) begin
      expect_true(!model.requests[partial[index]].error, $sformatf(
                  "partial write %0d answered SLVERR", index));
    end
    $display("MEASURE held_request_staging evictions=%0d held_b=%0d unloads=%0d done_after=%0d",
             WAITING, WB_ENTRIES - WAITING, stage_unloads - unloads, model.cycle - released);

    for (int unsigned index = EVICTIONS + 1; index < WB_ENTRIES; index++) begin
      u_mem.held_writes.delete(held[index]);
    end
    drain();
    expect_true(memory_image.exists(cleaned) && memory_image[cleaned] == model.shadow_value(
                cleaned), $sformatf("memory lacks the cleaned data of line %h", cleaned));
    for (int unsigned index = 0; index < WAITING; index++) begin
      expect_true(memory_image.exists(victim[index]) &&
                  memory_image[victim[index]] == model.shadow_value(victim[index]), $sformatf(
                  "memory lacks the WriteBack of victim %h", victim[index]));
    end
    commit(all_ways());
  endtask

  function automatic bit lost_listed(line_addr_t line);
    for (int unsigned entry = 0; entry < LOST_ENTRIES; entry++) begin
      if (bank_cfg.lost[entry].valid && bank_cfg.lost[entry].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic line_strb_t word_strobes(int unsigned word);
    return line_strb_t'(8'hFF) << (8 * word);
  endfunction

  // Core 0 owns the line, clean or L2-dirty in the L2, and core 1 may allocate only in the
  // line's way, so a miss of core 1 in the set evicts it
  task automatic owned_victim(line_addr_t line, bit l2_dirty, string what, output int way);
    way_mask_t [NUM_CORES-1:0] masks;
    int id;
    if (l2_dirty) begin
      run(0, OP_READ_UNIQUE, line, id);
      run_store(0, line);
      run_write_back(0, line, OP_WRITE_BACK, id);
    end
    run(0, OP_READ_UNIQUE, line, id);
    way = model.find_way(line);
    expect_true(way >= 0 && model.tag_entry(line).dirty == l2_dirty, $sformatf(
                "%s: owned line not resident with L2-dirty %0d", what, l2_dirty));
    if (way < 0) return;
    masks = all_ways();
    masks[1] = one_way(way);
    commit(masks);
    model.refetch_lines[line] = 1'b1;
  endtask

  // Core 0 stores `strb` and writes it back while core 1's miss evicts the line whose word
  // `failed_word` is broken. The back-invalidation crosses the write, so the eviction waits
  // for it and takes it into its write-back entry.
  task automatic write_into_eviction(line_addr_t line, line_addr_t miss, int way,
                                     int unsigned failed_word, op_e op, line_strb_t strb,
                                     string what, output l1_line_t written);
    int write;
    int read;
    int snoop;
    longint unsigned merges_before;
    model.store(0, line, model.rng.line(), strb);
    break_word(line, way, failed_word);
    merges_before = victim_merges;
    written = model.l1_line(0, line);
    write = model.issue(0, op, line, strb, written.data, 1'b1);
    read = model.issue(1, OP_READ_SHARED, miss);
    wait_snoop(0, line);
    cycles(40);
    snoop = last_snoop(0, line);
    expect_true(model.snoop_log[snoop].snoop == ACSNOOP_CLEAN_INVALID &&
                model.snoop_log[snoop].write_pending &&
                !model.snoop_log[snoop].resp[CR_DATA_TRANSFER], $sformatf(
                "%s: the back-invalidation did not cross the %s", what, op.name()));
    expect_true(model.requests[read].phase != REQ_DONE, $sformatf(
                "%s: the eviction did not wait for the write", what));
    model.release_request(write);
    wait_done(write);
    wait_done(read);
    drain();
    expect_true(!model.requests[write].error, $sformatf("%s: %s answered SLVERR", what,
                                                         op.name()));
    expect_true(victim_merges == merges_before + 1, $sformatf(
                "%s: the write did not merge into the eviction", what));
    expect_true(model.find_way(line) < 0, $sformatf("%s: the line was not evicted", what));
  endtask

  // The line went to memory once, with the given strobes and value, and is not listed lost
  function automatic void expect_written(line_addr_t line, int unsigned writes_before,
                                         line_strb_t strobes, line_data_t expected, string what);
    expect_true(count_of(model.aw_count, line) == writes_before + 1, $sformatf(
                "%s: %0d memory writes of the line, one expected", what,
                count_of(model.aw_count, line) - writes_before));
    expect_true(u_mem.last_strobes.exists(line) && u_mem.last_strobes[line] == strobes, $sformatf(
                "%s: write strobes %h, expected %h", what, u_mem.last_strobes[line], strobes));
    expect_true(memory_read(line) == expected, $sformatf(
                "%s: memory does not hold the written bytes over its own copy", what));
    expect_true(!lost_listed(line), $sformatf("%s: the line was put on the lost-line list", what));
  endfunction

  // The owner writes back part of a clean line whose word 6 has a double-bit error, while a
  // miss of another core evicts the line. The write merges into the eviction's copy, which
  // lacks word 6, and memory must end with the written bytes over its own copy of the rest:
  // words 2 and 3, bytes inside the failed word, a few bytes of another word by WriteClean,
  // and two writes, one merged before the owner's snoop answer and one crossing it.
  task automatic test_refetch_victim_write();
    localparam int unsigned FAILED_WORD = 6;
    line_addr_t line;
    line_addr_t miss;
    line_strb_t strb;
    line_strb_t second_strb;
    line_data_t memory_before;
    line_data_t expected;
    l1_line_t written;
    int way;
    int id;
    int first;
    int second;
    int read;
    int snoop;
    int unsigned writes_before;
    longint unsigned merges_before;
    string what;
    for (int unsigned round = 0; round < 4; round++) begin
      line = line_at(12'h1F8 + 2 * round, 50 + round);
      miss = line_at(12'h1F9 + 2 * round, 50 + round);
      what = $sformatf("round %0d, line %h", round, line);
      owned_victim(line, 1'b0, what, way);
      if (way < 0) continue;
      memory_before = memory_read(line);
      writes_before = count_of(model.aw_count, line);
      unique case (round)
        0: strb = word_strobes(2) | word_strobes(3);
        1: strb = line_strb_t'(8'h18) << (8 * FAILED_WORD);
        2: strb = line_strb_t'(8'h3C) << (8 * 1);
        default: begin
          strb = line_strb_t'(8'h18) << (8 * FAILED_WORD);
          second_strb = word_strobes(0);
        end
      endcase

      if (round < 3) begin
        write_into_eviction(line, miss, way, FAILED_WORD,
                            (round == 2) ? OP_WRITE_CLEAN : OP_WRITE_BACK, strb, what, written);
        expected = merge_bytes(memory_before, written.data, strb);
      end else begin
        // The WriteClean merges while the owner's answer is held back, and the WriteBack
        // that follows it crosses that answer
        model.snoop_delay_min[0] = 80;
        model.snoop_delay_max[0] = 80;
        model.store(0, line, model.rng.line(), strb);
        break_word(line, way, FAILED_WORD);
        merges_before = victim_merges;
        read = model.issue(1, OP_READ_SHARED, miss);
        wait_snoop(0, line);
        written = model.l1_line(0, line);
        first = model.issue(0, OP_WRITE_CLEAN, line, strb, written.data);
        wait_done(first);
        model.store(0, line, model.rng.line(), second_strb);
        written = model.l1_line(0, line);
        second = model.issue(0, OP_WRITE_BACK, line, second_strb, written.data, 1'b1);
        while (model.snoop_log[last_snoop(0, line)].resp == '0) @(posedge clk);
        snoop = last_snoop(0, line);
        expect_true(model.snoop_log[snoop].write_pending, $sformatf(
                    "%s: the owner's answer did not cross the WriteBack", what));
        cycles(20);
        expect_true(model.requests[read].phase != REQ_DONE, $sformatf(
                    "%s: the eviction did not wait for the WriteBack", what));
        model.release_request(second);
        wait_done(second);
        wait_done(read);
        drain();
        model.snoop_delay_min[0] = 0;
        model.snoop_delay_max[0] = 12;
        expect_true(!model.requests[first].error && !model.requests[second].error, $sformatf(
                    "%s: a write answered SLVERR", what));
        expect_true(victim_merges == merges_before + 2, $sformatf(
                    "%s: %0d writes merged into the eviction, two expected", what,
                    victim_merges - merges_before));
        expect_true(model.find_way(line) < 0, $sformatf("%s: the line was not evicted", what));
        strb |= second_strb;
        expected = merge_bytes(memory_before, written.data, strb);
      end

      expect_written(line, writes_before, ~word_strobes(FAILED_WORD) | strb, expected, what);
      expect_true(expected == model.shadow_value(line), $sformatf(
                  "%s: memory's copy with the written bytes is not the line's value", what));
      expect_clean_report(line, what);
      run(1, OP_READ_NOSNOOP, line, id);
      expect_true(!model.requests[id].error && model.requests[id].rsp_data == expected,
                  $sformatf("%s: a read after the eviction did not return the written bytes",
                            what));
      commit(all_ways());
    end
  endtask

  // As above with a full-line WriteBack and WriteClean, which cover the failed word, and
  // with the owner's snoop answer bringing its dirty line instead of a write. The whole line
  // goes to memory with every strobe set.
  task automatic test_refetch_victim_full();
    line_addr_t line;
    line_addr_t miss;
    l1_line_t written;
    int way;
    int id;
    int read;
    int snoop;
    int unsigned writes_before;
    longint unsigned merges_before;
    string what;
    for (int unsigned round = 0; round < 3; round++) begin
      line = line_at(12'h208 + 2 * round, 56 + round);
      miss = line_at(12'h209 + 2 * round, 56 + round);
      what = $sformatf("round %0d, line %h", round, line);
      owned_victim(line, 1'b0, what, way);
      if (way < 0) continue;
      writes_before = count_of(model.aw_count, line);
      if (round < 2) begin
        write_into_eviction(line, miss, way, 3 + round,
                            (round == 0) ? OP_WRITE_BACK : OP_WRITE_CLEAN, '1, what, written);
      end else begin
        model.store(0, line, model.rng.line(), word_strobes(1));
        break_word(line, way, 5);
        written = model.l1_line(0, line);
        merges_before = victim_merges;
        run(1, OP_READ_SHARED, miss, read);
        drain();
        snoop = last_snoop(0, line);
        expect_true(snoop >= 0 && model.snoop_log[snoop].resp[CR_DATA_TRANSFER] &&
                    model.snoop_log[snoop].resp[CR_PASS_DIRTY], $sformatf(
                    "%s: the owner did not pass its dirty line", what));
        expect_true(victim_merges == merges_before, $sformatf(
                    "%s: a write merged into the eviction", what));
        expect_true(model.find_way(line) < 0, $sformatf("%s: the line was not evicted", what));
      end
      expect_written(line, writes_before, '1, written.data, what);
      expect_clean_report(line, what);
      run(1, OP_READ_NOSNOOP, line, id);
      expect_true(!model.requests[id].error && model.requests[id].rsp_data == written.data,
                  $sformatf("%s: a read after the eviction did not return the written line",
                            what));
      commit(all_ways());
    end
  endtask

  // The write of such a merged eviction fails at memory. Its line goes on the lost-line list
  // as for any failed write, and later reads of it fail.
  task automatic test_refetch_victim_write_error();
    line_addr_t line;
    line_addr_t miss;
    line_data_t memory_before;
    line_strb_t strb;
    l1_line_t written;
    int way;
    int id;
    int unsigned writes_before;
    string what;
    line = line_at(12'h20C, 58);
    miss = line_at(12'h20D, 58);
    what = $sformatf("line %h", line);
    owned_victim(line, 1'b0, what, way);
    if (way < 0) return;
    memory_before = memory_read(line);
    writes_before = count_of(model.aw_count, line);
    strb = word_strobes(2) | word_strobes(3);
    u_mem.forced_write_errors[line] = 1;
    write_into_eviction(line, miss, way, 6, OP_WRITE_BACK, strb, what, written);
    expect_true(count_of(model.aw_count, line) == writes_before + 1, $sformatf(
                "%s: %0d memory writes of the line, one expected", what,
                count_of(model.aw_count, line) - writes_before));
    expect_true(u_mem.last_strobes.exists(line) && u_mem.last_strobes[line] == (~word_strobes(6)
                | strb), $sformatf("%s: write strobes %h", what, u_mem.last_strobes[line]));
    expect_true(memory_read(line) == memory_before, $sformatf(
                "%s: memory changed by a failed write", what));
    expect_true(lost_listed(line), $sformatf("%s: the failed write is not on the lost-line list",
                                             what));
    expect_true(reports_of(ERR_MEM_WRITE, line) == 1, $sformatf(
                "%s: %0d memory write errors reported, one expected", what,
                reports_of(ERR_MEM_WRITE, line)));
    expect_clean_report(line, what);

    // The line has no good copy left until software clears the entry
    id = model.issue(1, OP_READ_NOSNOOP, line);
    model.may_fail[id] = 1'b1;
    wait_done(id);
    expect_true(model.requests[id].error, $sformatf("%s: a read of the lost line answered OKAY",
                                                    what));
    model.shadow_push(line, memory_read(line), 1'b0);
    commit(all_ways());
  endtask

  // An L2-dirty line whose word 6 failed. Memory is stale, so the eviction writes the line
  // only if merged writes cover the whole failed word. Words 2 and 3 do not, and the line
  // goes on the lost-line list unwritten. Words 4 to 7 do, and the line is written whole.
  task automatic test_evict_dirty_failed_write();
    localparam int unsigned FAILED_WORD = 6;
    line_addr_t line;
    line_addr_t miss;
    line_data_t memory_before;
    line_strb_t strb;
    l1_line_t written;
    int way;
    int id;
    int unsigned writes_before;
    string what;
    for (int unsigned round = 0; round < 2; round++) begin
      line = line_at(12'h210 + 2 * round, 60 + round);
      miss = line_at(12'h211 + 2 * round, 60 + round);
      what = $sformatf("round %0d, L2-dirty line %h", round, line);
      owned_victim(line, 1'b1, what, way);
      if (way < 0) continue;
      memory_before = memory_read(line);
      writes_before = count_of(model.aw_count, line);
      strb = (round == 0) ? word_strobes(2) | word_strobes(3)
          : word_strobes(4) | word_strobes(5) | word_strobes(6) | word_strobes(7);
      write_into_eviction(line, miss, way, FAILED_WORD, OP_WRITE_BACK, strb, what, written);
      expect_true(reports_of(ERR_DOUBLE_DIRTY, line) == 1, $sformatf(
                  "%s: %0d reports of a failed dirty line, one expected", what,
                  reports_of(ERR_DOUBLE_DIRTY, line)));
      expect_true(reports_of(ERR_DOUBLE_CLEAN, line) == 0, $sformatf(
                  "%s: the failure was reported as one of a clean line", what));
      if (round == 0) begin
        expect_true(count_of(model.aw_count, line) == writes_before, $sformatf(
                    "%s: the failed line was written to memory", what));
        expect_true(memory_read(line) == memory_before, $sformatf("%s: memory changed", what));
        expect_true(lost_listed(line), $sformatf("%s: the line is not on the lost-line list",
                                                 what));
        id = model.issue(1, OP_READ_NOSNOOP, line);
        model.may_fail[id] = 1'b1;
        wait_done(id);
        expect_true(model.requests[id].error, $sformatf(
                    "%s: a read of the lost line answered OKAY", what));
        model.shadow_push(line, memory_read(line), 1'b0);
      end else begin
        expect_written(line, writes_before, '1, written.data, what);
        run(1, OP_READ_NOSNOOP, line, id);
        expect_true(!model.requests[id].error && model.requests[id].rsp_data == written.data,
                    $sformatf("%s: a read after the eviction did not return the line", what));
      end
      commit(all_ways());
    end
  endtask

  // WriteBack, WriteClean and Evict whose data the bank cannot keep are answered OKAY: a
  // merge into a failed word of an L2-dirty line, which lists the line, and a miss in a set
  // failed by a tag double-bit error. Neither failure can be cleaned out, so a reset ends
  // the test.
  task automatic test_write_back_failed();
    localparam int unsigned FAILED_WORD = 4;
    line_addr_t line;
    line_addr_t owned;
    line_addr_t cleaned;
    line_addr_t shared;
    line_addr_t fresh;
    line_strb_t strb;
    l1_line_t l1;
    fl2_sram_backdoor_pkg::bd_row_t broken_row;
    fl2_sram_backdoor_pkg::bd_row_t rewritten_row;
    logic [WORD_W-1:0] rewritten_word;
    int way;
    int id;
    int read;
    int unsigned row;
    int unsigned set;
    int unsigned waited;
    op_e op;
    string what;

    // Bytes 2 to 5 of the failed word and all of word 1, into an L2-dirty line owned by
    // core 0
    for (int unsigned round = 0; round < 2; round++) begin
      op = round == 0 ? OP_WRITE_BACK : OP_WRITE_CLEAN;
      line = line_at(12'h3A0 + round, 70);
      what = $sformatf("%s into the failed word of L2-dirty line %h", op.name(), line);
      run(0, OP_READ_UNIQUE, line, id);
      model.store(0, line, model.rng.line(), '1);
      l1 = model.l1_line(0, line);
      id = model.issue(0, OP_WRITE_BACK, line, '1, l1.data);
      wait_done(id);
      run(0, OP_READ_UNIQUE, line, id);
      way = model.find_way(line);
      expect_true(way >= 0 && model.tag_entry(line).dirty && model.l1_state(0, line) != L1_I,
                  $sformatf("%s: line not L2-dirty and owned by core 0", what));
      if (way < 0) continue;
      row = model.line_set(line) * NUM_WAYS + way;
      break_word(line, way, FAILED_WORD);
      broken_row = fl2_sram_backdoor_pkg::bd_read_row(model.data_path, row);

      strb = (line_strb_t'(8'h3C) << (8 * FAILED_WORD)) | word_strobes(1);
      model.store(0, line, model.rng.line(), strb);
      l1 = model.l1_line(0, line);
      id = model.issue(0, op, line, strb, l1.data);
      wait_done(id);
      expect_true(!model.requests[id].error, $sformatf("%s: answered SLVERR", what));
      expect_true(reports_of(ERR_DOUBLE_DIRTY, line) == 1, $sformatf(
                  "%s: %0d reports of a failed dirty line, one expected", what,
                  reports_of(ERR_DOUBLE_DIRTY, line)));
      expect_true(fl2_sram_backdoor_pkg::bd_read_row(model.data_path, row) == broken_row,
                  $sformatf("%s: the data row changed", what));
      expect_true(model.find_way(line) == way && model.tag_entry(line).dirty, $sformatf(
                  "%s: the line did not stay L2-dirty in way %0d", what, way));
      expect_true(lost_listed(line), $sformatf("%s: the line is not on the lost-line list", what));

      // Later reads fail. A clean copy left by the WriteClean is dropped first, because its
      // snoop data would serve the read.
      model.drop_clean(0, line);
      read = model.issue(1, OP_READ_SHARED, line);
      model.may_fail[read] = 1'b1;
      wait_done(read);
      expect_true(model.requests[read].error, $sformatf("%s: later read answered OKAY", what));

      // A whole-word write over the failed word leaves every word good, and the list still
      // fails reads of the line, whose lost bytes it does not bring back
      id = model.issue(1, OP_WRITE_NOSNOOP, line, word_strobes(FAILED_WORD), model.rng.line());
      wait_done(id);
      expect_true(!model.requests[id].error, $sformatf(
                  "%s: WriteNoSnoop of the failed word answered SLVERR", what));
      rewritten_row = fl2_sram_backdoor_pkg::bd_read_row(model.data_path, row);
      rewritten_word = rewritten_row[WORD_W*FAILED_WORD+:WORD_W];
      expect_true(rewritten_row[LINE_W+WORD_CHECK_W*FAILED_WORD+:WORD_CHECK_W] ==
                  word_check(rewritten_word) && rewritten_word ==
                  model.requests[id].data[WORD_W*FAILED_WORD+:WORD_W], $sformatf(
                  "%s: the WriteNoSnoop did not rewrite the failed word", what));
      read = model.issue(other(1), OP_READ_NOSNOOP, line);
      model.may_fail[read] = 1'b1;
      wait_done(read);
      expect_true(model.requests[read].error, $sformatf(
                  "%s: read after the failed word was rewritten answered OKAY", what));
      expect_true(lost_listed(line), $sformatf("%s: the line left the lost-line list", what));
    end

    // A set whose tag row holds the entries of three held lines, each with two check bits
    // flipped, so no broken entry can alias another line. A read finds them and fails the
    // set, so the writes and the Evict miss in it.
    set = 71;
    owned = line_at(12'h3B0, set);
    cleaned = line_at(12'h3B1, set);
    shared = line_at(12'h3B2, set);
    fresh = line_at(12'h3B3, set);
    what = $sformatf("set %0d failed", set % SETS_PER_BANK);
    run(0, OP_READ_UNIQUE, owned, id);
    model.store(0, owned, model.rng.line(), '1);
    run(0, OP_READ_UNIQUE, cleaned, id);
    model.store(0, cleaned, model.rng.line(), '1);
    run(1, OP_READ_SHARED, shared, id);
    drain();
    set = model.line_set(owned);
    model.inclusion_every = 0;
    @(negedge clk);
    for (int unsigned index = 0; index < 3; index++) begin
      line = index == 0 ? owned : index == 1 ? cleaned : shared;
      way = model.find_way(line);
      expect_true(way >= 0, $sformatf("%s: line %h not resident", what, line));
      if (way < 0) continue;
      fl2_sram_backdoor_pkg::bd_flip(model.tag_path, set, way * TAG_CODE_W + TAG_ENTRY_W);
      fl2_sram_backdoor_pkg::bd_flip(model.tag_path, set, way * TAG_CODE_W + TAG_ENTRY_W + 2);
    end

    read = model.issue(1, OP_READ_SHARED, fresh);
    model.may_fail[read] = 1'b1;
    wait_done(read);
    expect_true(model.requests[read].error, $sformatf("%s: read miss answered OKAY", what));
    expect_true(reports_of(ERR_TAG_DOUBLE, '0) == 1, $sformatf(
                "%s: %0d tag double-bit reports, one expected", what,
                reports_of(ERR_TAG_DOUBLE, '0)));
    expect_true(u_bank.u_pipeline.u_resolve.u_update.failed_sets[set],
                $sformatf("%s: the set is not marked failed", what));

    for (int unsigned index = 0; index < 3; index++) begin
      line = index == 0 ? owned : index == 1 ? cleaned : shared;
      op = index == 0 ? OP_WRITE_BACK : index == 1 ? OP_WRITE_CLEAN : OP_EVICT;
      expect_true(model.find_way(line) < 0, $sformatf("%s: line %h still hits", what, line));
      l1 = model.l1_line(index == 2 ? 1 : 0, line);
      id = model.issue(index == 2 ? 1 : 0, op, line, '1, l1.data);
      wait_done(id);
      expect_true(!model.requests[id].error, $sformatf("%s: %s of line %h answered SLVERR", what,
                                                      op.name(), line));
      expect_true(model.find_way(line) < 0, $sformatf("%s: %s allocated line %h", what,
                                                     op.name(), line));
    end
    expect_true(reports_of(ERR_TAG_DOUBLE, '0) == 1, $sformatf(
                "%s: %0d tag double-bit reports after the writes, one expected", what,
                reports_of(ERR_TAG_DOUBLE, '0)));

    read = model.issue(other(0, 2), OP_READ_SHARED, owned);
    model.may_fail[read] = 1'b1;
    wait_done(read);
    expect_true(model.requests[read].error, $sformatf("%s: read of the written line answered OKAY",
                                                      what));
    drain();

    @(posedge clk);
    rst_n <= 1'b0;
    cycles(3);
    rst_n <= 1'b1;
    waited = 0;
    while (!bank_cfg.init_done && waited < SETS_PER_BANK + 10) begin
      @(posedge clk);
      waited++;
    end
    model.inclusion_every = 64;
  endtask

  // Store and WriteClean by core 0
  task automatic owner_write_clean(line_addr_t line, line_strb_t strb, output int id);
    l1_line_t entry;
    model.store(0, line, model.rng.line(), strb);
    entry = model.l1_line(0, line);
    id = model.issue(0, OP_WRITE_CLEAN, line, strb, entry.data);
  endtask

  // The owner keeps the line UniqueClean after a CleanShared snoop and writes it back three
  // times before its snoop data has all arrived. The snoop data is older than every one of
  // those writes, so the L2 must keep the bytes of all three over it.
  task automatic test_merge_before_snoop_data();
    line_addr_t line;
    tag_entry_t entry;
    line_strb_t strobes[3];
    int writes[3];
    line_data_t stored;
    int id;
    int clean;
    int unsigned waited;
    line = line_at(12'h1A5, 45);
    // Words 0 and 1, words 4 and 5, then bytes 2 to 4 of word 6
    strobes[0] = 64'h0000_0000_0000_FFFF;
    strobes[1] = 64'h0000_FFFF_0000_0000;
    strobes[2] = 64'h001C_0000_0000_0000;
    model.clean_keep_unique_pct = 100;

    run(0, OP_READ_UNIQUE, line, id);
    run_store(0, line);

    // Only the first beat of the snoop data goes until the writes are in
    model.cd_gap_pct = 100;
    clean = model.issue(1, OP_CLEAN_SHARED, line);
    waited = 0;
    while (model.l1_state(0, line) != L1_UC && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    expect_true(model.l1_state(0, line) == L1_UC, "owner did not keep the line UniqueClean");

    for (int index = 0; index < 3; index++) begin
      owner_write_clean(line, strobes[index], writes[index]);
      if (index < 2) wait_done(writes[index], 300);
    end
    cycles(20);
    expect_true(model.requests[clean].phase != REQ_DONE && model.cd_out_data[0].size() > 0,
                "snoop data arrived before the writes merged");
    model.cd_gap_pct = 20;
    wait_done(writes[2]);
    wait_done(clean);
    drain();
    model.clean_keep_unique_pct = 50;

    entry = model.tag_entry(line);
    expect_true(entry.valid && entry.owner_valid && entry.owner == 0,
                "core 0 should still own the line");
    stored = model.read_data_row(model.line_set(line), model.find_way(line));
    expect_true(stored == model.shadow_value(line), $sformatf(
                "the L2 lost bytes merged before the snoop data: %s",
                first_difference(
                    model.shadow_value(line), stored
                )
                ));
    run(1, OP_READ_SHARED, line, id);
  endtask

  task automatic test_clean_owner();
    line_addr_t line;
    int id;
    int read;
    int snoop;
    line = line_at(12'h171, 21);
    run(0, OP_READ_UNIQUE, line, id);
    model.retain_pct = 100;
    read = model.issue(1, OP_READ_SHARED, line);
    wait_done(read, 300);
    snoop = last_snoop(0, line);
    expect_true(snoop >= 0 && model.snoop_log[snoop].snoop == ACSNOOP_READ_SHARED,
                "clean owner was not snooped with ReadShared");
    if (snoop >= 0) begin
      expect_true(
          model.snoop_log[snoop].resp[CR_IS_SHARED] && !model.snoop_log[snoop].write_pending &&
                  !model.snoop_log[snoop].resp[CR_DATA_TRANSFER],
          "owner answer not clean shared");
    end
    expect_true(model.l1_state(0, line) == L1_SC && model.l1_state(1, line) == L1_SC,
                "both cores should share the line");
    model.retain_pct = 70;
  endtask

  task automatic test_clean_unique_lost();
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t line;
    line_addr_t miss;
    int id;
    int read;
    int upgrade;
    int way;
    line = line_at(12'h181, 23);
    miss = line_at(12'h182, 23);
    run(0, OP_READ_SHARED, line, id);
    way = model.find_way(line);
    masks = all_ways();
    masks[1] = one_way(way);
    commit(masks);

    // Core 0 sits on the back-invalidation while its CleanUnique arrives
    model.snoop_delay_min[0] = 100;
    model.snoop_delay_max[0] = 100;
    model.lost_copy_write_pct = 100;
    read = model.issue(1, OP_READ_SHARED, miss);
    wait_snoop(0, line);
    upgrade = model.issue(0, OP_CLEAN_UNIQUE, line);
    cycles(20);
    model.snoop_delay_min[0] = 0;
    model.snoop_delay_max[0] = 12;
    wait_done(read);
    wait_done(upgrade);
    expect_true(model.requests[upgrade].nacks >= 1, "CleanUnique on a victim line was not NACKed");
    expect_true(count_of(model.ar_count, line) == 2, "CleanUnique miss did not refetch the line");
    expect_true(model.l1_state(0, line) == L1_UD, "core 0 should now own the line dirty");
    cycles(5);
    model.check_inclusion();
    run(1, OP_READ_SHARED, line, id);
    model.lost_copy_write_pct = 50;
    commit(all_ways());
  endtask

  task automatic test_fill_error();
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t line;
    line_addr_t first_line;
    line_addr_t second_line;
    int first;
    int second;
    int id;
    u_mem.latency_min = 40;
    u_mem.latency_max = 40;
    line = line_at(12'h191, 25);
    u_mem.forced_errors[line] = 1;
    first = model.issue(0, OP_READ_SHARED, line);
    wait_granted(first);
    cycles(5);
    second = model.issue(other(0), OP_READ_SHARED, line);
    wait_done(first);
    wait_done(second);
    expect_true(model.requests[first].error, "failed fill answered without SLVERR");
    expect_true(model.requests[second].error, "merged read of a failed fill answered OKAY");
    expect_true(model.find_way(line) < 0, "failed fill allocated the line");
    run(0, OP_READ_SHARED, line, id);
    expect_true(!model.requests[id].error, "refetch after a failed fill failed");

    // The only way of a set fails its fill while another miss waits for it
    first_line = line_at(12'h192, 27);
    second_line = line_at(12'h193, 27);
    masks = all_ways();
    masks[0] = one_way(3);
    commit(masks);
    u_mem.forced_errors[first_line] = 1;
    first = model.issue(0, OP_READ_SHARED, first_line);
    wait_granted(first);
    cycles(3);
    second = model.issue(0, OP_READ_SHARED, second_line);
    wait_done(first);
    wait_done(second);
    expect_true(model.requests[first].error, "failed fill answered without SLVERR");
    expect_true(!model.requests[second].error, "waiting miss failed");
    expect_true(model.requests[second].nacks >= 1, "waiting miss was not NACKed");
    expect_true(model.find_way(second_line) == 3, "waiting miss did not take the released way");
    commit(all_ways());
  endtask

  task automatic test_commit_victim();
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t line;
    line_addr_t later;
    line_addr_t hits[$];
    int id;
    int fill;
    longint commit_start;
    longint worst;
    int hit_ids[$];
    line  = line_at(12'h1A1, 29);
    later = line_at(12'h1A2, 29);
    for (int unsigned index = 0; index < 6; index++) begin
      hits.push_back(line_at(12'h1B0 + index, 31 + index));
      run(1, OP_READ_SHARED, hits[index], id);
    end
    masks = all_ways();
    masks[0] = one_way(2);
    commit(masks);
    u_mem.latency_min = 60;
    u_mem.latency_max = 60;

    // The fill has its way once its AR is out
    fill = model.issue(0, OP_READ_SHARED, line);
    while (count_of(model.ar_count, line) == 0) @(posedge clk);
    masks[0] = one_way(6);
    commit_start = model.cycle;
    void'(model.commit_masks(masks));

    // Hits from another core keep flowing around the commit
    for (int unsigned round = 0; round < 4; round++) begin
      foreach (hits[index]) model.drop_clean(1, hits[index]);
      foreach (hits[index]) hit_ids.push_back(model.issue(1, OP_READ_SHARED, hits[index]));
      foreach (hit_ids[index]) wait_done(hit_ids[index]);
    end
    wait_done(fill);
    while (model.commit_pending) @(posedge clk);
    expect_true(model.find_way(line) == 2, "reserved fill did not land in its way");
    expect_true(model.epoch_done[model.epoch_done.size()-1] + 2 >= model.requests[fill].answered,
                "commit done earlier the reserved fill landed");
    worst = 0;
    foreach (hit_ids[index]) begin
      if (model.requests[hit_ids[index]].granted - model.requests[hit_ids[index]].presented > worst)
          begin
        worst = model.requests[hit_ids[index]].granted - model.requests[hit_ids[index]].presented;
      end
    end
    $display("MEASURE commit_stall worst_grant_wait=%0d", worst - 1);
    expect_true(worst - 1 <= 16, $sformatf("a hit waited %0d cycles around a commit", worst - 1));
    run(0, OP_READ_SHARED, later, id);
    expect_true(model.find_way(later) == 6, "allocation after the commit outside the new mask");
    expect_true(commit_start > 0, "commit never started");
    commit(all_ways());
  endtask

  // Retirement meets a fill that has reserved the retiring way
  task automatic test_retire_fill();
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t line;
    int id;
    int fill;
    longint took;
    int unsigned retire_way;
    retire_way = 2;
    line = line_at(12'h1C1, 17);
    masks = all_ways();
    masks[0] = one_way(retire_way) | one_way(5);
    commit(masks);
    u_mem.latency_min = 150;
    u_mem.latency_max = 150;
    fill = model.issue(0, OP_READ_SHARED, line);
    while (count_of(model.ar_count, line) == 0) @(posedge clk);
    walk(WORK_RETIRE, WALK_WAY, retire_way, 0, '0, '1, took);
    expect_true(model.requests[fill].phase == REQ_DONE, "walk ended before the reserved fill");
    expect_true(walk_revisits > 0, "the walker never found the reserved way");
    expect_true(valid_in_way(retire_way) == 0, "retired way still holds a line");
    expect_true(model.find_way(line) != int'(retire_way), "line left in the retired way");
    u_mem.latency_min = 20;
    u_mem.latency_max = 40;
    run(1, OP_READ_SHARED, line, id);
    run(0, OP_READ_UNIQUE, line_at(12'h1C2, 17), id);
    expect_true(model.find_way(line_at(12'h1C2, 17)) == 5, "miss allocated outside its ways");
    $display("MEASURE retire_fill cycles=%0d revisits=%0d", took, walk_revisits);
  endtask

  // Cycles in which an MSHR kept its line for the walker
  longint unsigned walk_kept_cycles;

  always @(posedge clk) begin
    if (!rst_n) walk_kept_cycles <= 0;
    else if (u_bank.u_mshr.u_entries.walk_kept != '0) walk_kept_cycles <= walk_kept_cycles + 1;
  end

  // Traffic of walk_busy_line, shared with its forked process
  bit busy_traffic;
  longint unsigned busy_served;

  // Every core keeps asking for one line with ReadUnique while its way is retired. Each
  // request snoops the last owner, so an MSHR holds the line at every cycle and hands
  // it to the next waiter when it ends, unless the walker has claimed it.
  task automatic test_walk_busy_line();
    way_mask_t [NUM_CORES-1:0] masks;
    line_addr_t busy;
    int unsigned retire_way;
    int id;
    longint took;
    longint unsigned served_at_walk_end;
    retire_way = 3;
    busy = line_at(12'h2A1, 21);
    masks = all_ways();
    masks[0] = one_way(retire_way) | one_way(6);
    commit(masks);
    run(0, OP_READ_UNIQUE, busy, id);
    expect_true(model.find_way(busy) == int'(retire_way), "busy line not placed in the way to retire");
    commit(all_ways());
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      model.snoop_delay_min[core] = 20;
      model.snoop_delay_max[core] = 40;
    end

    busy_traffic = 1'b1;
    busy_served = 0;
    fork
      begin
        int ids[NUM_CORES];
        foreach (ids[core]) ids[core] = -1;
        while (busy_traffic) begin
          for (int unsigned core = 0; core < NUM_CORES; core++) begin
            if (ids[core] >= 0 && model.requests[ids[core]].phase == REQ_DONE) begin
              busy_served++;
              ids[core] = -1;
            end
            if (ids[core] < 0 && model.l1_state(core, busy) == L1_I
                && model.line_request(core, busy) < 0) begin
              ids[core] = model.issue(core, OP_READ_UNIQUE, busy);
            end
          end
          @(posedge clk);
        end
      end
    join_none
    cycles(200);
    walk(WORK_RETIRE, WALK_WAY, retire_way, 0, '0, '1, took, 8000);
    served_at_walk_end = busy_served;
    cycles(400);
    expect_true(busy_served > served_at_walk_end + 2,
                "the busy line stopped being served after the walk");
    busy_traffic = 1'b0;
    drain();

    expect_true(walk_revisits > 0, "the walker never found the busy line held");
    expect_true(walk_kept_cycles > 0, "no MSHR kept the busy line for the walker");
    expect_true(valid_in_way(retire_way) == 0, "retired way still holds a line");
    expect_true(model.find_way(busy) != int'(retire_way), "busy line left in the retired way");
    $display("MEASURE walk_busy_line cycles=%0d revisits=%0d kept=%0d served=%0d", took,
             walk_revisits, walk_kept_cycles, busy_served);
  endtask

  // Retirement under random traffic, then more traffic with the way out of use
  task automatic test_retire_walk();
    int unsigned retire_way;
    int unsigned held_lines;
    longint took;
    longint unsigned writes;
    setup_random(4, 6, 1500);
    run_random(100000);
    model.random_budget = 4000;
    model.random_enabled = 1'b1;
    cycles(300);
    retire_way = model.rng.below(NUM_WAYS);
    held_lines = valid_in_way(retire_way);
    writes = memory_writes();
    walk(WORK_RETIRE, WALK_WAY, retire_way, 0, '0, '1, took);
    expect_true(held_lines > 0, "retired way held no line when the walk started");
    expect_true(valid_in_way(retire_way) == 0, "retired way still holds a line after the walk");
    $display("MEASURE retire_walk cycles=%0d lines=%0d revisits=%0d writes=%0d", took, held_lines,
             walk_revisits, memory_writes() - writes);
    run_random(200000);
    drain();
    expect_true(valid_in_way(retire_way) == 0, "line allocated into the retired way");
  endtask

  // Clean every entry after traffic has stopped, so memory must then be current
  task automatic test_maint_clean();
    longint took;
    longint unsigned writes;
    setup_random(4, 6, 2000);
    run_random(100000);
    drain();
    writes = memory_writes();
    walk(WORK_CLEAN, WALK_ALL, 0, 0, '0, '1, took);
    expect_true(memory_writes() > writes, "the clean wrote nothing to memory");
    expect_memory_current("after clean");
    $display("MEASURE maint_clean cycles=%0d writes=%0d", took, memory_writes() - writes);
    setup_random(4, 6, 1000);
    run_random(100000);
  endtask

  // Clean and invalidate an address range under traffic, by address
  task automatic test_maint_range();
    longint took;
    line_addr_t range_start;
    line_addr_t range_end;
    int unsigned gone;
    setup_random(4, 6, 2000);
    run_random(100000);
    drain();
    range_start = model.pool[0];
    range_end = model.pool[0];
    foreach (model.pool[index]) begin
      if (model.pool[index] < range_start) range_start = model.pool[index];
      if (model.pool[index] > range_end) range_end = model.pool[index];
    end
    range_end = range_start + (range_end - range_start) / 2;
    walk(WORK_CLEAN_INVALIDATE, WALK_RANGE, 0, 0, range_start, range_end, took, 200000);
    gone = 0;
    foreach (model.pool[index]) begin
      if (model.pool[index] >= range_start && model.pool[index] <= range_end) begin
        expect_true(model.find_way(model.pool[index]) < 0, "line of the range still valid");
        gone++;
      end
    end
    expect_true(gone > 0, "no line of the pool in the range");
    expect_memory_current("after clean and invalidate", range_start, range_end);
    $display("MEASURE maint_range cycles=%0d lines=%0d", took, gone);
  endtask

  // Resets that follow a walker grant closely. Reset does not clear this history, so it
  // sees the grant two edges back as $past does.
  logic [1:0] raw_walk_grants;
  logic reset_seen;
  int unsigned grants_across_reset;
  int unsigned outcomes_at_reset;

  always @(posedge clk) begin
    raw_walk_grants <= {raw_walk_grants[0], u_bank.walk_grant};
    reset_seen <= !rst_n;
    if (rst_n && reset_seen && raw_walk_grants[1]) grants_across_reset <= grants_across_reset + 1;
    if (!rst_n && u_bank.p2_walk) outcomes_at_reset <= outcomes_at_reset + 1;
  end

  task automatic start_clean_walk();
    walk_cmd_t command;
    command = '0;
    command.kind = WORK_CLEAN;
    command.scope = WALK_ALL;
    @(posedge clk);
    u_env.walk_cmd <= command;
    u_env.walk_start <= 1'b1;
    @(posedge clk);
    u_env.walk_start <= 1'b0;
  endtask

  // A reset of <length> cycles whose first edge comes <gap> edges after the edge that
  // takes a walker grant (0 is that same edge)
  task automatic reset_after_grant(int unsigned gap, int unsigned length);
    int unsigned waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!u_bank.walk_grant && waited < 2000);
    if (!u_bank.walk_grant) begin
      tb_error($sformatf("%s: no walker grant within %0d cycles", test_name, waited));
      return;
    end
    repeat (gap) @(negedge clk);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    waited = 0;
    while (!bank_cfg.init_done && waited < SETS_PER_BANK + 10) begin
      @(posedge clk);
      waited++;
    end
    expect_true(waited <= SETS_PER_BANK + 4, $sformatf("init took %0d cycles after reset", waited));
  endtask

  // Short resets while a clean walk runs over dirty lines: two cycles from the edge of a
  // grant and one cycle just after it, where the grant is two edges before the first edge
  // after reset, and one cycle while the outcome of a visit is in P2
  task automatic test_walk_reset();
    longint took;
    int id;
    grants_across_reset = 0;
    outcomes_at_reset = 0;
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned index = 0; index < 6; index++) begin
        run(index % NUM_CORES, OP_READ_UNIQUE, line_at(12'h2C0 + index, 40 + index), id);
        run_store(index % NUM_CORES, line_at(12'h2C0 + index, 40 + index));
      end
      start_clean_walk();
      cycles(50 + model.rng.below(50));
      case (round)
        0: reset_after_grant(0, 2);
        1: reset_after_grant(1, 1);
        default: reset_after_grant(2, 1);
      endcase
      expect_true(!bank_cfg.walk_busy, "walk still busy after reset");
    end
    expect_true(grants_across_reset == 2, $sformatf(
                "%0d resets began within two edges of a walker grant", grants_across_reset));
    expect_true(outcomes_at_reset == 1, $sformatf(
                "%0d resets came with a walk outcome in P2", outcomes_at_reset));

    // The walker works after the resets
    run(0, OP_READ_UNIQUE, line_at(12'h2D0, 3), id);
    run_store(0, line_at(12'h2D0, 3));
    walk(WORK_CLEAN, WALK_ENTRY, model.find_way(line_at(12'h2D0, 3)), 3, '0, '1, took);
    drain();
    expect_memory_current("after the walk that followed the resets");
  endtask

  // One grant per cycle with every port streaming hits to its own sets
  task automatic test_throughput();
    longint start_grants;
    longint window;
    model.present_pct = 100;
    u_mem.latency_min = 20;
    u_mem.latency_max = 20;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      for (int unsigned index = 0; index < 8; index++) begin
        model.stream_lines[core].push_back(line_at(12'h200 + core, core * 8 + index));
      end
    end
    model.stream_enabled = 1'b1;
    cycles(1500);
    window = 1000;
    start_grants = model.grant_count;
    cycles(window);
    $display("MEASURE p0_throughput grants=%0d cycles=%0d", model.grant_count - start_grants,
             window);
    expect_true(
        model.grant_count - start_grants == window, $sformatf(
        "%0d grants in %0d cycles of streaming hits", model.grant_count - start_grants, window));
    model.stream_enabled = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------
  // Random tests

  task automatic setup_random(int unsigned sets, int unsigned extra_tags, int unsigned budget);
    int unsigned first_set;
    first_set = model.rng.below(SETS_PER_BANK);
    model.pool.delete();
    for (int unsigned set_index = 0; set_index < sets; set_index++) begin
      for (int unsigned tag = 0; tag < NUM_WAYS + extra_tags; tag++) begin
        model.pool.push_back(line_at(12'h300 + tag, first_set + 7 * set_index));
      end
    end
    model.random_budget = budget;
    model.random_created = 0;
    model.wb_cross_pct = 30;
    model.write_delay_max = 20;
    model.commit_delay_pct = 30;
    model.commit_delay_max = 16;
    model.present_pct = 70;
    u_mem.read_error_pct = 2;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      model.snoop_delay_min[core] = 0;
      model.snoop_delay_max[core] = 20;
      model.snoop_ready_pct[core] = 70;
    end
  endtask

  task automatic run_random(int unsigned limit);
    int unsigned waited;
    model.random_enabled = 1'b1;
    waited = 0;
    while (model.random_created < model.random_budget && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (model.random_created < model.random_budget) begin
      tb_error($sformatf(
               "%s: only %0d of %0d requests issued in %0d cycles",
               test_name,
               model.random_created,
               model.random_budget,
               limit
               ));
    end
    model.random_enabled = 1'b0;
    u_mem.read_error_pct = 0;
  endtask

  task automatic test_random();
    setup_random(3, 6, 4000);
    model.commit_every = 1500;
    run_random(200000);
  endtask

  // One set, fewer ways per core, so victims and NACKs for a way dominate
  task automatic test_random_narrow();
    setup_random(1, NUM_WAYS / 2, 3000);
    model.commit_every = 400;
    run_random(200000);
  endtask

  // Each core keeps to its own lines, so lines meet only through sets and victims
  task automatic test_random_private();
    setup_random(2, 2 * NUM_WAYS, 3000);
    model.private_lines = 1'b1;
    model.commit_every  = 800;
    run_random(200000);
  endtask

  // Every port keeps its read responses in request order, so reads behind an older one
  // are answered as hits or sent back, and come again once they are no longer behind
  task automatic test_random_same_id();
    setup_random(2, NUM_WAYS / 2, 3000);
    model.same_id_order = 1'b1;
    model.commit_every  = 800;
    run_random(200000);
    expect_true(model.behind_count > 0, "no read was sent back");
    $display("MEASURE random_same_id sent_back=%0d", model.behind_count);
  endtask

  task automatic test_random_reset();
    int unsigned waited;
    longint released;
    setup_random(2, 4, 1500);
    run_random(100000);
    model.random_budget  = 3000;
    model.random_enabled = 1'b1;
    u_mem.read_error_pct = 2;
    cycles(200);

    // Reset in the middle of traffic, then traffic from the first cycle after it
    @(posedge clk);
    rst_n <= 1'b0;
    cycles(3);
    rst_n <= 1'b1;
    released = model.cycle;
    model.present_pct = 100;
    waited = 0;
    while (!bank_cfg.init_done && waited < SETS_PER_BANK + 10) begin
      @(posedge clk);
      waited++;
    end
    expect_true(waited <= SETS_PER_BANK + 4, $sformatf("init took %0d cycles after reset", waited));
    run_random(200000);
    expect_true(model.grant_count > 0 && released > 0, "no traffic after reset");
  endtask

  // ---------------------------------------------------------------------------------
  // Code self-check against the published vectors

  function automatic void check_code_vectors();
    tag_entry_t entry;
    expect_true(word_check(64'h0000_0000_0000_0001) == 8'h07, "SECDED vector 1");
    expect_true(word_check(64'h8000_0000_0000_0000) == 8'h57, "SECDED vector 2");
    expect_true(word_check(64'hFFFF_FFFF_FFFF_FFFF) == 8'hD8, "SECDED vector 3");
    expect_true(word_check(64'h0123_4567_89AB_CDEF) == 8'h42, "SECDED vector 4");
    if (NUM_CORES == 4 && TAG_ENTRY_W == 27) begin
      entry = tag_entry_t'(27'h557_9BAE);
      expect_true(entry_check(entry) == 7'h04, "SECDED tag vector");
    end
  endfunction

  // ---------------------------------------------------------------------------------
  // Main

  initial begin
    int unsigned waited;
    if (!$value$plusargs("test=%s", test_name)) test_name = "read_miss_hit";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 400000;
    trace_on = $value$plusargs("trace=%h", trace_line);
    if ($value$plusargs("interleave=%d", u_mem.interleave_pct))
      $display("R interleave %0d%%", u_mem.interleave_pct);
    tb_seed = seed;
    memory_salt = mix64(seed);
    init_codes();
    model = new(BANK_ID, seed);
    u_env.model = model;
    u_mem.seed(seed);
    check_code_vectors();

    rst_n = 1'b0;
    cycles(4);
    rst_n <= 1'b1;
    waited = 0;
    while (!bank_cfg.init_done && waited < SETS_PER_BANK + 10) begin
      @(posedge clk);
      waited++;
    end
    expect_true(waited <= SETS_PER_BANK + 4, $sformatf("init took %0d cycles after reset", waited));
    $display("TEST %s seed=%0d cores=%0d ways=%0d bank=%0d", test_name, seed, NUM_CORES, NUM_WAYS,
             BANK_ID);

    case (test_name)
      "read_miss_hit": test_read_miss_hit();
      "write_hit_miss": test_write_hit_miss();
      "evict_dirty": test_evict_dirty();
      "merge_read_shared": test_merge_read_shared();
      "nack_wake": test_nack_wake();
      "victim_reserved": test_victim_reserved();
      "snoop_write_back": test_snoop_write_back();
      "clean_owner": test_clean_owner();
      "clean_after_evict": test_clean_after_evict();
      "evict_crossing_write": test_evict_crossing_write();
      "clean_unique_lost": test_clean_unique_lost();
      "fill_error": test_fill_error();
      "commit_victim": test_commit_victim();
      "clean_shared_owner": test_clean_shared_owner();
      "way_wait": test_way_wait();
      "way_order": test_way_order();
      "way_evict_waiter": test_way_evict_waiter();
      "way_commit_open": test_way_commit_open();
      "way_refetch_place": test_way_refetch_place();
      "way_turn_wakes": test_way_turn_wakes();
      "read_behind": test_read_behind();
      "way_wait_line": test_way_wait_line();
      "evict_victim_holder": test_evict_victim_holder();
      "data_double_error": test_data_double_error();
      "refetch_read": test_refetch_read();
      "refetch_merge": test_refetch_merge();
      "refetch_owner_data": test_refetch_owner_data();
      "refetch_partial_write": test_refetch_partial_write();
      "refetch_sparse_write": test_refetch_sparse_write();
      "refetch_mem_error": test_refetch_mem_error();
      "refetch_scrub": test_refetch_scrub();
      "refetch_reserved": test_refetch_reserved();
      "refetch_race": test_refetch_race();
      "refetch_busy_write": test_refetch_busy_write();
      "refetch_partial_free": test_refetch_partial_free();
      "refetch_partial_busy": test_refetch_partial_busy();
      "refetch_busy_mem_error": test_refetch_busy_mem_error();
      "refetch_partial_snoop_data": test_refetch_partial_snoop_data();
      "refetch_victim_write": test_refetch_victim_write();
      "refetch_victim_full": test_refetch_victim_full();
      "held_request_writeback": test_held_request_writeback();
      "held_request_staging": test_held_request_staging();
      "refetch_victim_write_error": test_refetch_victim_write_error();
      "evict_dirty_failed_write": test_evict_dirty_failed_write();
      "write_back_failed": test_write_back_failed();
      "merge_before_snoop_data": test_merge_before_snoop_data();
      "throughput": test_throughput();
      "random": test_random();
      "random_narrow": test_random_narrow();
      "random_private": test_random_private();
      "random_same_id": test_random_same_id();
      "random_reset": test_random_reset();
      "retire_fill": test_retire_fill();
      "retire_walk": test_retire_walk();
      "walk_busy_line": test_walk_busy_line();
      "maint_clean": test_maint_clean();
      "maint_range": test_maint_range();
      "walk_reset": test_walk_reset();
      "scrub_interval_change": test_scrub_interval_change();
      "scrub_enable_toggle": test_scrub_enable_toggle();
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase

    drain();
    model.final_check();
    $display(
        "STATS grants=%0d nacks=%0d wakes=%0d spurious_wakes=%0d discards=%0d crossings=%0d kept_unique=%0d",
        model.grant_count, model.nack_count, model.wake_count, model.spurious_wakes,
        model.discard_count, model.cross_count, model.keep_unique_count);
    if (error_count == 0) $display("TEST PASSED %s seed=%0d", test_name, seed);
    else $display("TEST FAILED %s seed=%0d errors=%0d", test_name, seed, error_count);
    $finish;
  end

  // Run limit
  initial begin
    #1;
    while (model == null) #1;
    forever begin
      @(posedge clk);
      if (model.cycle > longint'(cycle_limit)) begin
        tb_error($sformatf("%s: run limit of %0d cycles reached", test_name, cycle_limit));
        $display("TEST FAILED %s seed=%0d errors=%0d", test_name, seed, error_count);
        $finish;
      end
    end
  end

endmodule
