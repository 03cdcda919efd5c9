// A clean owner answers a ReadShared snoop IsShared=1 without data, and nothing waits

  task automatic test_clean_owner_snoop();
    fl2_tb_req read_x;
    addr_t line_x;
    int reader;
    longint unsigned start;
    bit answered;
    line_data_t data;

    @(posedge clk);
    set_backpressure(0);
    set_snoop_delay(-1, 0, 6);
    l1[0].snoop_keep_pct = 100;
    l1[0].snoop_data_pct = 0;

    for (int i = 0; i < 24; i++) begin
      line_x = set_line(i, 52 + i / NUM_BANKS, 32'hC000 + i);
      reader = 1 + i % (NUM_CORES - 1);

      // Core 0 owns X clean (UC) after a ReadUnique without a store
      l1_upgrade(0, line_x);
      tb_check(l1_state(0, line_x) == L1_UC, $sformatf(
               "setup: core 0 holds %08h in %s, UC expected", line_x,
               state_name(l1_state(0, line_x))));
      wait_quiet();

      if (i % 3 == 2) begin
        read_x = l1_request(reader, REQ_READ_NOSNOOP, line_x);
      end else begin
        read_x = l1_request(reader, REQ_LOAD, line_x);
      end
      start = tb_cycle;
      answered = 1'b0;
      while (!read_x.done) begin
        if (ace_crvalid[0] && ace_crready[0] && ace_crresp[0][CR_IS_SHARED] &&
            !ace_crresp[0][CR_DATA_TRANSFER]) begin
          answered = 1'b1;
        end
        if (tb_cycle - start > 1000) begin
          tb_error($sformatf("read of %08h owned clean by core 0 not done after 1000 cycles",
                             line_x));
          dump_outstanding();
          finish_test("request did not complete");
        end
        @(posedge clk);
      end
      if (answered) scenario_hit("clean owner answers IsShared without data");
      tb_check(!read_x.error, $sformatf("read of %08h answered with an error", line_x));
      tb_check(l1_state(0, line_x) == L1_SC, $sformatf(
               "core 0 holds %08h in %s after answering IsShared, SC expected", line_x,
               state_name(l1_state(0, line_x))));

      // Core 0 upgrades again and stores, and the reader sees it
      l1_store_word(0, line_x, {$urandom, $urandom});
      l1_load(reader, line_x, data);
    end
    l1[0].snoop_keep_pct = 50;
    l1[0].snoop_data_pct = 30;
    scenario_require("clean owner answers IsShared without data", 12);
  endtask
