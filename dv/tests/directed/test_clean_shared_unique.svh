// An owner keeps UniqueClean after passing dirty data on a CleanShared snoop, then stores

  task automatic test_clean_shared_unique();
    fl2_tb_req read_x;
    addr_t line_x;
    line_data_t first;
    line_data_t second;
    line_data_t data;
    longint unsigned transactions;
    int unsigned answers;
    bit clean_seen;
    bit read_snooped;

    @(posedge clk);
    set_backpressure(0);
    set_snoop_delay(-1, 0, 6);
    l1[0].snoop_keep_pct = 100;
    l1[0].snoop_unique_pct = 100;
    l1[0].record_snoops = 1'b1;

    for (int i = 0; i < 16; i++) begin
      line_x = set_line(i, 40 + i / NUM_BANKS, 32'hD000 + i);
      first = random_line();
      second = random_line();

      // Core 0 holds X UniqueDirty
      l1_make_unique(0, line_x, first);
      tb_check(l1_state(0, line_x) == L1_UD, $sformatf("setup: core 0 holds %08h in %s, UD expected",
                                                       line_x, state_name(l1_state(0, line_x))));
      wait_quiet();

      // Core 1 cleans X, and core 0 passes the dirty data but stays unique
      answers = l1[0].answered.size();
      l1_clean_shared(1, line_x);
      clean_seen = 1'b0;
      for (int a = int'(answers); a < l1[0].answered.size(); a++) begin
        if (l1[0].answered[a].line == addr_line(line_x) &&
            l1[0].answered[a].kind == ACSNOOP_CLEAN_SHARED &&
            l1[0].answered[a].resp[CR_DATA_TRANSFER] && l1[0].answered[a].resp[CR_PASS_DIRTY] &&
            l1[0].answered[a].resp[CR_IS_SHARED]) begin
          clean_seen = 1'b1;
        end
      end
      if (clean_seen) scenario_hit("CleanShared answered with PassDirty, UniqueClean kept");
      tb_check(l1_state(0, line_x) == L1_UC, $sformatf(
               "core 0 holds %08h in %s after the CleanShared snoop, UC expected", line_x,
               state_name(l1_state(0, line_x))));
      wait_quiet();

      // Silent store, UniqueClean to UniqueDirty without a transaction
      transactions = l1[0].transactions;
      l1_store(0, line_x, second, '1);
      tb_check(l1[0].transactions == transactions, $sformatf(
               "core 0 sent a transaction to store to %08h held UC", line_x));

      // Core 1 must get the new data, so the block has to snoop core 0
      answers = l1[0].answered.size();
      read_x = l1_request(1, REQ_LOAD, line_x);
      directed_wait(read_x, 2000, $sformatf("core 1 ReadShared of %08h", line_x));
      read_snooped = 1'b0;
      for (int a = int'(answers); a < l1[0].answered.size(); a++) begin
        if (l1[0].answered[a].line == addr_line(line_x) &&
            l1[0].answered[a].kind == ACSNOOP_READ_SHARED) begin
          read_snooped = 1'b1;
        end
      end
      tb_check(read_snooped, $sformatf("core 1 ReadShared of %08h sent no snoop to core 0, which holds it UD",
                                       line_x));
      tb_check(!read_x.error && read_x.result == second, $sformatf(
               "core 1 read %08h without core 0's store", line_x));
      wait_quiet();
    end
    l1[0].snoop_keep_pct = 50;
    l1[0].snoop_unique_pct = 50;
    scenario_require("CleanShared answered with PassDirty, UniqueClean kept", 16);
  endtask
