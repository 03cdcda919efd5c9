// Directed and performance tests, included in fl2_tb

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] OFFSET_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] OFFSET_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] OFFSET_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] OFFSET_MASK_SHADOW = 12'h010;
  localparam logic [APB_ADDR_W-1:0] OFFSET_MASK_ACTIVE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] OFFSET_COMMIT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] OFFSET_COMMIT_STATUS = 12'h034;

  localparam logic [31:0] ID_VALUE = 32'h464C_3201;
  localparam int unsigned INIT_LIMIT = SETS_PER_BANK + 4;
  localparam int unsigned HIT_LATENCY_LIMIT = 6;
  localparam int unsigned HIT_LATENCY_DESIGN = 5;
  localparam int unsigned HIT_BANDWIDTH_PERCENT = 85;

  // Scenario counters, so a race test fails when its race never happened
  int unsigned scenario_hits[string];

  function automatic void scenario_hit(string scenario);
    if (!scenario_hits.exists(scenario)) scenario_hits[scenario] = 0;
    scenario_hits[scenario]++;
  endfunction

  function automatic int unsigned scenario_count(string scenario);
    return scenario_hits.exists(scenario) ? scenario_hits[scenario] : 0;
  endfunction

  function automatic void scenario_require(string scenario, int unsigned minimum);
    int unsigned count;
    count = scenario_count(scenario);
    $display("scenario '%s' reached %0d times", scenario, count);
    if (count < minimum) begin
      tb_error($sformatf("scenario '%s' reached %0d times, at least %0d needed", scenario,
                         count, minimum));
    end
  endfunction

  // Requests with a bound on their completion. A hang ends the test at once.
  task automatic directed_wait(fl2_tb_req req, int unsigned limit, string what);
    longint unsigned start;
    start = tb_cycle;
    while (!req.done) begin
      if (tb_cycle - start > limit) begin
        tb_error($sformatf("%s: not done after %0d cycles", what, limit));
        dump_outstanding();
        finish_test("request did not complete");
      end
      @(posedge clk);
    end
    if (req.aborted) tb_error($sformatf("%s: aborted", what));
  endtask

  task automatic directed_wait_all(ref fl2_tb_req reqs[$], input int unsigned limit,
                                   input string what);
    foreach (reqs[i]) directed_wait(reqs[i], limit, $sformatf("%s, request %0d", what, i));
  endtask

  task automatic directed_load(input int core, input addr_t addr);
    fl2_tb_req req;
    req = l1_request(core, REQ_LOAD, addr);
    directed_wait(req, 10000, $sformatf("core %0d load of %08h", core, addr));
  endtask

  // Transaction of a request that the block has taken and not yet answered
  function automatic bit txn_in_flight(int core, line_addr_t line, txn_kind_e kind);
    fl2_tb_txn txn;
    if (!l1[core].busy.exists(line)) return 1'b0;
    txn = l1[core].busy[line];
    return txn.kind == kind && txn.presented && !txn.done;
  endfunction

  function automatic bit snoop_waiting(int core, line_addr_t line, logic [3:0] kind);
    foreach (l1[core].snoops[i]) begin
      if (l1[core].snoops[i].line == line && l1[core].snoops[i].kind == kind) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Registers
  task automatic reg_read(input logic [APB_ADDR_W-1:0] offset, output logic [31:0] value);
    logic slverr;
    u_apb.read(offset, value, slverr);
    if (slverr) tb_error($sformatf("APB read of offset %03h answered PSLVERR", offset));
  endtask

  task automatic reg_expect(input logic [APB_ADDR_W-1:0] offset, input logic [31:0] expected,
                            input logic [31:0] mask, input string what);
    logic [31:0] value;
    reg_read(offset, value);
    if ((value & mask) != (expected & mask)) begin
      tb_error($sformatf("%s: offset %03h reads %08h, expected %08h under mask %08h", what,
                         offset, value, expected, mask));
    end
  endtask

  function automatic way_mask_t way_bit(int unsigned way);
    return way_mask_t'(1) << way;
  endfunction

  // Shadow masks for every core, commit, wait for done and check the active masks
  task automatic commit_masks(input way_mask_t masks[NUM_CORES]);
    logic [31:0] status;
    longint unsigned start;
    for (int c = 0; c < NUM_CORES; c++) begin
      u_apb.write(OFFSET_MASK_SHADOW + 12'(4 * c), 32'(masks[c]));
    end
    u_apb.write(OFFSET_COMMIT, 32'h1);
    start = tb_cycle;
    do begin
      reg_read(OFFSET_COMMIT_STATUS, status);
      if (tb_cycle - start > 2000) begin
        tb_error($sformatf("commit not done after 2000 cycles, COMMIT_STATUS %08h", status));
        break;
      end
    end while (status[2:1] == 2'b00);
    if (status[2]) tb_error("mask commit rejected");
    u_apb.write(OFFSET_COMMIT_STATUS, 32'h6);
    for (int c = 0; c < NUM_CORES; c++) begin
      reg_expect(OFFSET_MASK_ACTIVE + 12'(4 * c), 32'(masks[c]), '1,
                 $sformatf("MASK_ACTIVE[%0d] after commit", c));
    end
  endtask

  task automatic commit_all_ways();
    way_mask_t masks[NUM_CORES];
    foreach (masks[c]) masks[c] = '1;
    commit_masks(masks);
  endtask

  // Line address helpers: a line in a given bank and set, numbered by tag
  function automatic addr_t set_line(int unsigned bank, int unsigned set, int unsigned tag);
    return make_addr(bank % NUM_BANKS, set % SETS_PER_BANK, tag);
  endfunction

  // Port monitor for the performance tests. Latency is counted in rising edges from the
  // AR handshake to the first R handshake of the same read.
  bit monitor_latency = 1'b0;
  bit monitor_beats = 1'b0;
  longint unsigned monitor_cycle = 0;
  longint unsigned monitor_window_cycles = 0;
  longint unsigned monitor_window_beats = 0;
  longint unsigned monitor_ar_cycle[NUM_CORES][16][$];
  addr_t monitor_ar_addr[NUM_CORES][16][$];
  bit monitor_in_burst[NUM_CORES];
  int unsigned latency_values[$];
  addr_t latency_addrs[$];
  int latency_cores[$];

  always @(posedge clk) begin
    monitor_cycle++;
    if (!rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int i = 0; i < 16; i++) begin
          monitor_ar_cycle[c][i].delete();
          monitor_ar_addr[c][i].delete();
        end
        monitor_in_burst[c] = 1'b0;
      end
    end else begin
      if (monitor_beats) monitor_window_cycles++;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (ace_arvalid[c] && ace_arready[c]) begin
          monitor_ar_cycle[c][ace_arid[c]].push_back(monitor_cycle);
          monitor_ar_addr[c][ace_arid[c]].push_back(ace_araddr[c]);
        end
        if (ace_rvalid[c] && ace_rready[c]) begin
          if (monitor_beats) monitor_window_beats++;
          if (!monitor_in_burst[c] && monitor_ar_cycle[c][ace_rid[c]].size() > 0) begin
            if (monitor_latency) begin
              latency_values.push_back(
                  int'(monitor_cycle - monitor_ar_cycle[c][ace_rid[c]][0]));
              latency_addrs.push_back(monitor_ar_addr[c][ace_rid[c]][0]);
              latency_cores.push_back(c);
            end
            void'(monitor_ar_cycle[c][ace_rid[c]].pop_front());
            void'(monitor_ar_addr[c][ace_rid[c]].pop_front());
          end
          monitor_in_burst[c] = !ace_rlast[c];
        end
      end
    end
  end

  // Port trace for reducing a failure: +trace_from=<cycle> +trace_to=<cycle> prints every
  // handshake on the ACE and memory ports in that range
  longint unsigned trace_from = 0;
  longint unsigned trace_to = 0;
  logic [NUM_CORES-1:0] trace_arvalid = '0;

  initial begin
    longint unsigned value;
    if ($value$plusargs("trace_from=%d", value)) trace_from = value;
    if ($value$plusargs("trace_to=%d", value)) trace_to = value;
  end

  always @(posedge clk) begin
    if (rst_n && monitor_cycle >= trace_from && monitor_cycle < trace_to) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (ace_arvalid[c] && !trace_arvalid[c]) begin
          $display("trace %0d core %0d AR valid addr %08h", monitor_cycle, c, ace_araddr[c]);
        end
        if (ace_arvalid[c] && ace_arready[c]) begin
          $display("trace %0d core %0d AR id %0d addr %08h snoop %04b len %0d burst %0d",
                   monitor_cycle, c, ace_arid[c], ace_araddr[c], ace_arsnoop[c], ace_arlen[c],
                   ace_arburst[c]);
        end
        if (ace_rvalid[c] && ace_rready[c]) begin
          $display("trace %0d core %0d R id %0d resp %04b last %0d data %016h", monitor_cycle, c,
                   ace_rid[c], ace_rresp[c], ace_rlast[c], ace_rdata[c][63:0]);
        end
        if (ace_awvalid[c] && ace_awready[c]) begin
          $display("trace %0d core %0d AW id %0d addr %08h snoop %03b len %0d", monitor_cycle, c,
                   ace_awid[c], ace_awaddr[c], ace_awsnoop[c], ace_awlen[c]);
        end
        if (ace_wvalid[c] && ace_wready[c] && ace_wlast[c]) begin
          $display("trace %0d core %0d W last", monitor_cycle, c);
        end
        if (ace_bvalid[c] && ace_bready[c]) begin
          $display("trace %0d core %0d B id %0d resp %02b", monitor_cycle, c, ace_bid[c],
                   ace_bresp[c]);
        end
        if (ace_acvalid[c] && ace_acready[c]) begin
          $display("trace %0d core %0d AC addr %08h snoop %04b", monitor_cycle, c,
                   ace_acaddr[c], ace_acsnoop[c]);
        end
        if (ace_crvalid[c] && ace_crready[c]) begin
          $display("trace %0d core %0d CR resp %05b", monitor_cycle, c, ace_crresp[c]);
        end
        if (ace_cdvalid[c] && ace_cdready[c] && ace_cdlast[c]) begin
          $display("trace %0d core %0d CD last", monitor_cycle, c);
        end
        if (ace_rack[c]) $display("trace %0d core %0d RACK", monitor_cycle, c);
        if (ace_wack[c]) $display("trace %0d core %0d WACK", monitor_cycle, c);
      end
      trace_arvalid = ace_arvalid & ~ace_arready;
      if (mem_arvalid && mem_arready) begin
        $display("trace %0d mem AR id %0d addr %08h", monitor_cycle, mem_arid, mem_araddr);
      end
      if (mem_rvalid && mem_rready && mem_rlast) begin
        $display("trace %0d mem R last id %0d resp %02b", monitor_cycle, mem_rid, mem_rresp);
      end
      if (mem_awvalid && mem_awready) begin
        $display("trace %0d mem AW id %0d addr %08h", monitor_cycle, mem_awid, mem_awaddr);
      end
      if (mem_bvalid && mem_bready) begin
        $display("trace %0d mem B id %0d resp %02b", monitor_cycle, mem_bid, mem_bresp);
      end
    end
  end

  `include "test_reset_mid_traffic.svh"
  `include "test_first_cycle_access.svh"
  `include "test_stream_miss.svh"
  `include "test_snoop_vs_writeback.svh"
  `include "test_same_id_one_way.svh"
  `include "test_dirty_victim_both.svh"
  `include "test_makeunique_after_evict.svh"
  `include "test_merged_readshared.svh"
  `include "test_victim_reserved_way.svh"
  `include "test_backinval_vs_cleanunique.svh"
  `include "test_writeclean_merge.svh"
  `include "test_makeunique_discard.svh"
  `include "test_clean_owner_snoop.svh"
  `include "test_nosnoop_fill_writeback.svh"
  `include "test_hit_latency.svh"
  `include "test_hit_bandwidth.svh"
  `include "test_clean_shared_unique.svh"
  `include "test_reserved_set_wait.svh"
  `include "test_cr_with_eviction.svh"
  `include "test_reserved_entry_writeback.svh"
  `include "test_way_wait_order.svh"
  `include "test_way_wait_random.svh"
  `include "test_write_record_limit.svh"
  `include "test_write_record_hang.svh"
  `include "test_write_record_dirty.svh"
  `include "test_write_record_cross.svh"
  `include "test_write_record_snoop.svh"
  // Read bank internals, which the gate-level netlist does not have
`ifndef FL2_TB_RANDOM_ONLY
  `include "test_mshr_full_wake.svh"
  `include "test_held_request_writeback.svh"
  `include "test_behind_livelock.svh"
  `include "test_behind_random.svh"
  `include "test_filled_read_held.svh"
  `include "test_behind_miss_fill.svh"
  `include "test_reset_counted_b.svh"
`endif

  // Dispatch, one process per test
  `FL2_TEST(test_dirty_victim_both)
`ifndef FL2_TB_RANDOM_ONLY
  `FL2_TEST(test_reset_mid_traffic)
  `FL2_TEST(test_first_cycle_access)
  `FL2_TEST(test_stream_miss)
  `FL2_TEST(test_snoop_vs_writeback)
  `FL2_TEST(test_same_id_one_way)
  `FL2_TEST(test_makeunique_after_evict)
  `FL2_TEST(test_merged_readshared)
  `FL2_TEST(test_victim_reserved_way)
  `FL2_TEST(test_backinval_vs_cleanunique)
  `FL2_TEST(test_writeclean_merge)
  `FL2_TEST(test_makeunique_discard)
  `FL2_TEST(test_clean_owner_snoop)
  `FL2_TEST(test_nosnoop_fill_writeback)
  `FL2_TEST(test_hit_latency)
  `FL2_TEST(test_hit_bandwidth)
  `FL2_TEST(test_clean_shared_unique)
  `FL2_TEST(test_reserved_set_wait)
  `FL2_TEST(test_cr_with_eviction)
  `FL2_TEST(test_reserved_entry_writeback)
  `FL2_TEST(test_way_wait_order)
  `FL2_TEST(test_way_wait_random)
  `FL2_TEST(test_mshr_full_wake)
  `FL2_TEST(test_held_request_writeback)
  `FL2_TEST(test_write_record_limit)
  `FL2_TEST(test_behind_livelock)
  `FL2_TEST(test_behind_random)
  `FL2_TEST(test_filled_read_held)
  `FL2_TEST(test_behind_miss_fill)
  `FL2_TEST(test_write_record_hang)
  `FL2_TEST(test_write_record_dirty)
  `FL2_TEST(test_write_record_cross)
  `FL2_TEST(test_write_record_snoop)
  `FL2_TEST(test_reset_counted_b)
`endif
