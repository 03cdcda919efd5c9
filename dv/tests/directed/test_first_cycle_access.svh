// Requests in the first cycle after reset, on every ACE port and on APB

  // Port levels per rising edge after reset; edge 1 is the first one with rst_n high
  int first_cycle_edge = 0;
  int first_cycle_ar_edge[NUM_CORES];
  int first_cycle_ready_edge[NUM_CORES];
  int first_cycle_setup_edge = 0;
  int first_cycle_apb_done_edge = 0;
  int first_cycle_mem_edge = 0;
  bit first_cycle_watch = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_cycle_edge = 0;
      for (int c = 0; c < NUM_CORES; c++) begin
        first_cycle_ar_edge[c] = 0;
        first_cycle_ready_edge[c] = 0;
      end
      first_cycle_setup_edge = 0;
      first_cycle_apb_done_edge = 0;
      first_cycle_mem_edge = 0;
    end else if (first_cycle_watch) begin
      first_cycle_edge++;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (first_cycle_ar_edge[c] == 0 && (ace_arvalid[c] || ace_awvalid[c])) begin
          first_cycle_ar_edge[c] = first_cycle_edge;
        end
        if (first_cycle_ready_edge[c] == 0 && (ace_arready[c] || ace_awready[c] || ace_wready[c])) begin
          first_cycle_ready_edge[c] = first_cycle_edge;
        end
        if (first_cycle_edge < SETS_PER_BANK && (ace_rvalid[c] || ace_bvalid[c] || ace_acvalid[c])) begin
          tb_error($sformatf("core %0d: R, B or AC valid at edge %0d after reset, before the tags are initialised",
                             c, first_cycle_edge));
        end
      end
      if (first_cycle_setup_edge == 0 && apb_psel && !apb_penable) begin
        first_cycle_setup_edge = first_cycle_edge;
      end
      if (first_cycle_apb_done_edge == 0 && apb_psel && apb_penable && apb_pready) begin
        first_cycle_apb_done_edge = first_cycle_edge;
      end
      if (first_cycle_mem_edge == 0 && (mem_arvalid || mem_awvalid || mem_wvalid)) begin
        first_cycle_mem_edge = first_cycle_edge;
      end
    end
  end

  // APB traffic queued in reset, so its setup phase falls on the first edge after it.
  // A commit written before the tags are initialised must show busy and run afterwards.
  task automatic first_cycle_apb(int round);
    logic [31:0] value;
    int edge_seen;
    longint unsigned start;

    u_apb.write(OFFSET_COMMIT, 32'h1);
    reg_expect(OFFSET_ID, ID_VALUE, '1, "ID in the first cycles after reset");
    reg_read(OFFSET_STATUS, value);
    edge_seen = first_cycle_edge;
    if (edge_seen < SETS_PER_BANK) begin
      tb_check(value[0] == 1'b0, $sformatf("STATUS %08h shows init_done at edge %0d", value,
                                           edge_seen));
      tb_check(value[1] == 1'b1, $sformatf(
               "STATUS %08h does not show commit_busy for a commit written before init_done",
               value));
    end else begin
      tb_error($sformatf("round %0d: APB too slow to see initialisation (edge %0d)", round,
                         edge_seen));
    end
    reg_read(OFFSET_COMMIT_STATUS, value);
    if (first_cycle_edge < SETS_PER_BANK) begin
      tb_check(value[0] == 1'b1, $sformatf(
               "COMMIT_STATUS %08h not busy for a commit waiting for initialisation", value));
    end

    // init_done rises within the limit and never early
    start = tb_cycle;
    do begin
      reg_read(OFFSET_STATUS, value);
      edge_seen = first_cycle_edge;
      if (value[0] && edge_seen < SETS_PER_BANK) begin
        tb_error($sformatf("STATUS.init_done high at edge %0d, before %0d tag rows can be written",
                           edge_seen, SETS_PER_BANK));
      end
      if (!value[0] && edge_seen > INIT_LIMIT + 1) begin
        tb_error($sformatf("STATUS.init_done still low at edge %0d, limit %0d", edge_seen,
                           INIT_LIMIT));
        break;
      end
    end while (!value[0]);

    // The early commit then completes with the reset masks
    do begin
      reg_read(OFFSET_COMMIT_STATUS, value);
      if (tb_cycle - start > 1000) begin
        tb_error($sformatf("commit written in the first cycle not done, COMMIT_STATUS %08h",
                           value));
        break;
      end
    end while (value[2:1] == 2'b00);
    tb_check(value[1] == 1'b1 && value[2] == 1'b0,
             $sformatf("commit written in the first cycle ended with COMMIT_STATUS %08h", value));
    u_apb.write(OFFSET_COMMIT_STATUS, 32'h6);
    for (int c = 0; c < NUM_CORES; c++) begin
      reg_expect(OFFSET_MASK_ACTIVE + 12'(4 * c), 32'(way_mask_t'('1)), '1,
                 $sformatf("MASK_ACTIVE[%0d] after the early commit", c));
    end
  endtask

  task automatic test_first_cycle_access();
    fl2_tb_req reqs[$];
    addr_t addr[NUM_CORES];
    line_data_t data;
    bit apb_done;

    for (int round = 0; round < 4; round++) begin
      apb_done = 1'b0;
      fork
        begin
          wait (in_reset);
          first_cycle_apb(round);
          apb_done = 1'b1;
        end
      join_none
      first_cycle_watch = 1'b1;
      apply_reset(random_range(1, 6));

      // The L1 models leave reset at the first edge with rst_n high and drive their
      // requests from that edge, so the block samples them at edge 2, the earliest an AXI
      // master may present a transfer. The model may start a request a cycle later, so
      // most ports, not every port, are counted at edge 2.
      @(posedge clk);
      reqs.delete();
      for (int c = 0; c < NUM_CORES; c++) begin
        addr[c] = set_line(c, 3 * round + c, 32'h1F00 + 16 * round + c);
        data = random_line();
        case ((c + round) % 4)
          0: reqs.push_back(l1_request(c, REQ_LOAD, addr[c]));
          1: reqs.push_back(l1_request(c, REQ_STORE, addr[c], data, '1));
          2: reqs.push_back(l1_request(c, REQ_WRITE_NOSNOOP, addr[c], data, '1));
          default: reqs.push_back(l1_request(c, REQ_READ_NOSNOOP, addr[c]));
        endcase
      end
      directed_wait_all(reqs, 3000, $sformatf("round %0d first-cycle requests", round));
      while (!apb_done) @(posedge clk);
      first_cycle_watch = 1'b0;

      for (int c = 0; c < NUM_CORES; c++) begin
        if (first_cycle_ar_edge[c] == 2) scenario_hit("request in the first cycle after reset");
        tb_check(first_cycle_ar_edge[c] != 0 && first_cycle_ar_edge[c] <= 4, $sformatf(
                 "round %0d core %0d: request first presented at edge %0d, not in the first cycles",
                 round, c, first_cycle_ar_edge[c]));
        tb_check(first_cycle_ready_edge[c] >= SETS_PER_BANK, $sformatf(
                 "round %0d core %0d: ready high at edge %0d, before initialisation ends", round, c,
                 first_cycle_ready_edge[c]));
        tb_check(first_cycle_ready_edge[c] != 0 && first_cycle_ready_edge[c] <= INIT_LIMIT + 1,
                 $sformatf("round %0d core %0d: ready first high at edge %0d, limit %0d", round,
                           c, first_cycle_ready_edge[c], INIT_LIMIT));
      end
      tb_check(first_cycle_setup_edge == 1, $sformatf(
               "round %0d: APB setup phase at edge %0d, not in the first cycle", round,
               first_cycle_setup_edge));
      tb_check(first_cycle_apb_done_edge != 0 && first_cycle_apb_done_edge < SETS_PER_BANK,
               $sformatf("round %0d: first APB transfer done at edge %0d, APB must answer during initialisation",
                         round, first_cycle_apb_done_edge));
      tb_check(first_cycle_mem_edge == 0 || first_cycle_mem_edge >= SETS_PER_BANK, $sformatf(
               "round %0d: memory request at edge %0d, before initialisation ends", round,
               first_cycle_mem_edge));
      $display("round %0d: ready at edge %0d, first APB transfer done at edge %0d", round,
               first_cycle_ready_edge[0], first_cycle_apb_done_edge);

      // The lines read after reset come from memory, and a second pass sees the writes
      reqs.delete();
      for (int c = 0; c < NUM_CORES; c++) begin
        reqs.push_back(l1_request((c + 1) % NUM_CORES, REQ_LOAD, addr[c]));
      end
      directed_wait_all(reqs, 3000, $sformatf("round %0d reads after the first cycle", round));
    end
    scenario_require("request in the first cycle after reset", 2 * NUM_CORES);
  endtask
