// Bank smoke test: a miss, a hit, an upgrade, a write-back and an eviction
module fl2_bank_smoke_tb;
  import fl2_pkg::*;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  fl2_bank_req_if req ();
  fl2_rsp_if rsp ();
  fl2_snp_if #(.PEERS(NUM_CORES)) snp ();
  fl2_mem_if mem ();
  fl2_cfg_if cfg ();

  fl2_bank #(
      .BANK_ID(0)
  ) u_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .rsp  (rsp),
      .snp  (snp),
      .mem  (mem),
      .cfg  (cfg)
  );

  int errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    $display("[%0d] FAIL: %s", cycle, message);
    errors++;
  endtask

  // Memory contents start as a pattern of the line address
  line_data_t memory[line_addr_t];
  int unsigned memory_writes = 0;

  function automatic line_data_t pattern(line_addr_t line, int unsigned salt);
    line_data_t value;
    for (int unsigned w = 0; w < LINE_W / 32; w++) begin
      value[32*w+:32] = 32'(line) * 32'h9E37_79B9 + 32'(w) + 32'(salt) * 32'h0101_0101;
    end
    return value;
  endfunction

  function automatic line_data_t memory_line(line_addr_t line);
    if (memory.exists(line)) return memory[line];
    return pattern(line, 0);
  endfunction

  // Memory reads, answered in order after a fixed latency
  mshr_idx_t read_ids[$];
  line_addr_t read_lines[$];
  int unsigned read_beat = 0;
  int unsigned read_delay = 0;

  assign mem.ar_ready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      mem.r_valid <= 1'b0;
      read_beat = 0;
    end else begin
      if (mem.ar_valid && mem.ar_ready) begin
        read_ids.push_back(mem.ar_id);
        read_lines.push_back(mem.ar_line);
      end
      if (mem.r_valid && mem.r_ready) begin
        read_beat++;
        if (read_beat == BEATS_PER_LINE) begin
          read_beat = 0;
          void'(read_ids.pop_front());
          void'(read_lines.pop_front());
          read_delay = 6;
        end
      end
      if (read_delay > 0) read_delay--;
      mem.r_valid <= read_ids.size() > 0 && read_delay == 0
          && !(mem.r_valid && mem.r_ready && read_beat == 0 && read_ids.size() == 0);
      if (read_ids.size() > 0) begin
        line_data_t value;
        value = memory_line(read_lines[0]);
        mem.r_id   <= read_ids[0];
        mem.r_data <= value[BEAT_W*read_beat+:BEAT_W];
        mem.r_resp <= RESP_OKAY;
        mem.r_last <= read_beat == BEATS_PER_LINE - 1;
      end
    end
  end

  // Memory writes
  wb_idx_t write_ids[$];
  line_addr_t write_lines[$];
  line_data_t write_data;
  int unsigned write_beat = 0;

  assign mem.aw_ready = 1'b1;
  assign mem.w_ready  = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      mem.b_valid <= 1'b0;
      write_beat = 0;
    end else begin
      mem.b_valid <= 1'b0;
      if (mem.aw_valid && mem.aw_ready) begin
        write_ids.push_back(mem.aw_id);
        write_lines.push_back(mem.aw_line);
      end
      if (mem.w_valid && mem.w_ready) begin
        write_data[BEAT_W*write_beat+:BEAT_W] = mem.w_data;
        if (mem.w_last != (write_beat == BEATS_PER_LINE - 1)) fail("W last out of place");
        write_beat++;
        if (write_beat == BEATS_PER_LINE) begin
          write_beat = 0;
          if (write_ids.size() == 0) begin
            fail("W data without AW");
          end else begin
            memory[write_lines[0]] = write_data;
            memory_writes++;
            mem.b_valid <= 1'b1;
            mem.b_id <= write_ids[0];
            mem.b_resp <= RESP_OKAY;
            void'(write_ids.pop_front());
            void'(write_lines.pop_front());
          end
        end
      end
    end
  end

  // Snoop ports: every core answers from state I after two cycles
  int unsigned snoops_seen[NUM_CORES];
  snp_req_t pending_snoop[NUM_CORES][$];

  assign snp.req_ready = '1;
  assign snp.cd_valid = '0;
  assign snp.cd = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      snp.cr_valid <= '0;
      for (int c = 0; c < NUM_CORES; c++) snoops_seen[c] = 0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (snp.cr_valid[c] && snp.cr_ready[c]) begin
          snp.cr_valid[c] <= 1'b0;
          void'(pending_snoop[c].pop_front());
        end
        if (snp.req_valid[c] && snp.req_ready[c]) begin
          pending_snoop[c].push_back(snp.req[c]);
          snoops_seen[c]++;
        end
        if (!snp.cr_valid[c] && pending_snoop[c].size() > 0) begin
          snp.cr_valid[c] <= 1'b1;
          snp.cr[c].resp <= '0;
          snp.cr[c].write_pending <= 1'b0;
          snp.cr[c].tag <= pending_snoop[c][0].tag;
        end
      end
    end
  end

  // Requests
  function automatic logic [ADDR_W-1:0] line_address(int unsigned tag, int unsigned set);
    logic [ADDR_W-1:0] addr;
    addr = '0;
    addr[OFFSET_W+BANK_BITS+:SET_W] = set_idx_t'(set);
    addr[ADDR_W-1-:TAG_W] = tag_t'(tag);
    return addr;
  endfunction

  task automatic send(int unsigned port, op_e op, logic [ADDR_W-1:0] addr, line_data_t data,
                      output rsp_t answer, output int unsigned latency);
    longint unsigned start;
    req.valid <= '0;
    req.req[port].bank <= '0;
    req.req[port].op <= op;
    req.req[port].addr <= addr;
    req.req[port].slot <= slot_idx_t'(port);
    req.req[port].replay <= 1'b0;
    req.req[port].strb <= op_is_write(op) ? '1 : '0;
    req.req[port].data <= data;
    req.valid[port] <= 1'b1;
    do @(posedge clk); while (!req.ready[port]);
    start = cycle;
    req.valid[port] <= 1'b0;
    forever begin
      @(posedge clk);
      if (rsp.valid && rsp.rsp.port == core_idx_t'(port)) begin
        answer  = rsp.rsp;
        latency = int'(cycle - start);
        break;
      end
      if (cycle - start > 2000) begin
        fail($sformatf("no response to op %0d at %h", op, addr));
        answer  = '0;
        latency = 0;
        break;
      end
    end
  endtask

  rsp_t answer;
  int unsigned latency;
  line_data_t written;
  logic [ADDR_W-1:0] line_a;

  initial begin
    rst_n = 1'b0;
    req.valid = '0;
    cfg.commit = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) cfg.mask_next[c] = '1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (cfg.init_done);
    @(posedge clk);

    line_a = line_address(5, 3);

    // Read miss
    send(0, OP_READ_SHARED, line_a, '0, answer, latency);
    if (answer.kind != RSP_DATA || answer.error) fail("read miss: not a data response");
    if (answer.data != memory_line(addr_line(line_a))) fail("read miss: wrong data");
    if (!answer.shared) fail("read miss: ReadShared not answered shared");
    $display("read miss answered after %0d cycles", latency);

    // Read hit
    send(0, OP_READ_SHARED, line_a, '0, answer, latency);
    if (answer.kind != RSP_DATA || answer.data != memory_line(addr_line(line_a))) begin
      fail("read hit: wrong data");
    end
    // The response leaves P3, three cycles after the grant in P0
    if (latency != 3) fail($sformatf("read hit: %0d cycles from grant, expected 3", latency));

    // Upgrade by another core snoops the first one
    send(1, OP_READ_UNIQUE, line_a, '0, answer, latency);
    if (answer.kind != RSP_DATA || answer.shared) fail("read unique: wrong response");
    if (answer.data != memory_line(addr_line(line_a))) fail("read unique: wrong data");
    if (snoops_seen[0] != 1) fail("read unique: core 0 not snooped");

    // Owner writes the line back
    written = pattern(addr_line(line_a), 7);
    send(1, OP_WRITE_BACK, line_a, written, answer, latency);
    if (answer.kind != RSP_DONE || !answer.is_write || answer.error)
      fail("write-back: bad response");

    send(2 % NUM_CORES, OP_READ_SHARED, line_a, '0, answer, latency);
    if (answer.data != written) fail("read after write-back: wrong data");

    // Fill the set until the dirty line is evicted and written to memory
    for (int unsigned t = 0; t < NUM_WAYS + 1; t++) begin
      send(0, OP_READ_SHARED, line_address(100 + t, 3), '0, answer, latency);
      if (answer.data != memory_line(addr_line(line_address(100 + t, 3)))) begin
        fail($sformatf("streaming read %0d: wrong data", t));
      end
    end
    repeat (50) @(posedge clk);
    if (!memory.exists(addr_line(line_a)) || memory[addr_line(line_a)] != written) begin
      fail("eviction: dirty line not written to memory");
    end

    // Refetch the evicted line from memory
    send(1, OP_READ_SHARED, line_a, '0, answer, latency);
    if (answer.data != written) fail("refetch: wrong data");

    if (errors == 0) begin
      $display("bank smoke test passed (%0d memory writes)", memory_writes);
      $finish;
    end else begin
      $fatal(1, "bank smoke test FAILED with %0d errors", errors);
    end
  end

  initial begin
    #200000;
    $fatal(1, "bank smoke test FAILED: time-out");
  end

endmodule
