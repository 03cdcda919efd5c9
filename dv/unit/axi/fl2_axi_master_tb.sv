// AXI4 master test: random bank traffic against a memory with random stalls
/* verilator lint_off BLKSEQ */
module fl2_axi_master_tb;
  import fl2_pkg::*;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned MEM_BANK_SHIFT_READ = MSHR_W;
  localparam int unsigned MEM_BANK_SHIFT_WRITE = WB_W;

  logic clk;
  logic rst_n;

  fl2_mem_bus_if banks ();
  fl2_axi_if axi ();

  fl2_axi_master u_axi_master (
      .clk  (clk),
      .rst_n(rst_n),
      .banks(banks),
      .axi  (axi)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Beat contents both sides can compute
  function automatic beat_data_t read_beat(line_addr_t line, int unsigned beat);
    return {32'(line), 32'(beat), ~32'(line), 32'hf111_0000 ^ 32'(beat)};
  endfunction

  function automatic beat_data_t write_beat(line_addr_t line, int unsigned beat);
    return {~32'(line), 32'hc0de_0000 ^ 32'(beat), 32'(line), 32'(beat) << 8};
  endfunction

  // Most lines are written whole, and the others with strobes low on some bytes, none at all
  // on some beats
  function automatic logic [BEAT_BYTES-1:0] write_strobes(line_addr_t line, int unsigned beat);
    logic [31:0] mix;
    logic [15:0] strobes;
    mix = (32'(line) ^ (32'(beat) << 7)) * 32'h9E37_79B1;
    strobes = mix[15:0] ^ mix[31:16];
    if (mix[31:29] != 3'd0) return '1;
    return (strobes[3:0] == 4'd0) ? '0 : BEAT_BYTES'(strobes);
  endfunction

  function automatic int unsigned read_id_bank(logic [MEM_ID_W-1:0] id);
    return (NUM_BANKS == 1) ? 0 : 32'(id) >> MEM_BANK_SHIFT_READ;
  endfunction

  function automatic int unsigned write_id_bank(logic [MEM_ID_W-1:0] id);
    return (NUM_BANKS == 1) ? 0 : 32'(id) >> MEM_BANK_SHIFT_WRITE;
  endfunction

  int unsigned errors;
  longint unsigned checks;

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // Bank side state
  line_addr_t read_line[NUM_BANKS][NUM_MSHRS];
  bit read_busy[NUM_BANKS][NUM_MSHRS];
  int unsigned read_beats[NUM_BANKS][NUM_MSHRS];
  bit write_busy[NUM_BANKS][WB_ENTRIES];
  bit ar_taken[NUM_BANKS];
  bit aw_taken[NUM_BANKS];
  line_addr_t w_queue[NUM_BANKS][$];
  int unsigned w_beat[NUM_BANKS];
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned strobed_beats;

  // AW priority of request write-backs over walker ones
  int unsigned work_passed;
  int unsigned request_first;
  int unsigned work_first;

  // Memory side state
  typedef struct {
    logic [MEM_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    int unsigned delay;
  } request_t;

  request_t mem_reads[$];
  request_t mem_aws[$];
  request_t mem_bs[$];
  int unsigned mem_r_beat;
  int unsigned mem_w_beat;
  beat_data_t mem_w_data[$];
  logic [BEAT_BYTES-1:0] mem_w_strb[$];
  logic mem_w_last[$];
  bit traffic;

  task automatic reset_all();
    rst_n = 1'b0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      for (int unsigned mshr = 0; mshr < NUM_MSHRS; mshr++) read_busy[bank][mshr] = 1'b0;
      for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) write_busy[bank][entry] = 1'b0;
      w_queue[bank].delete();
      ar_taken[bank] = 1'b0;
      aw_taken[bank] = 1'b0;
      w_beat[bank]   = 0;
    end
    banks.ar_valid = '0;
    banks.aw_valid = '0;
    banks.aw_work  = '0;
    banks.w_valid  = '0;
    work_passed = 0;
    banks.r_ready  = '0;
    mem_reads.delete();
    mem_aws.delete();
    mem_bs.delete();
    mem_w_data.delete();
    mem_w_strb.delete();
    mem_w_last.delete();
    mem_r_beat  = 0;
    mem_w_beat  = 0;
    axi.arready = 1'b0;
    axi.awready = 1'b0;
    axi.wready  = 1'b0;
    axi.rvalid  = 1'b0;
    axi.bvalid  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Everything is sampled and driven at the falling edge
  initial begin : run
    errors = 0;
    checks = 0;
    reads_done = 0;
    writes_done = 0;
    strobed_beats = 0;
    request_first = 0;
    work_first = 0;
    traffic = 1'b1;
    reset_all();

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // Handshakes of the last rising edge were sampled there; drain idle at the end
      if (cycle == CYCLES - 2000) traffic = 1'b0;
      if (cycle == CYCLES / 2) begin
        // Reset in mid-traffic drops everything outstanding on both sides
        reset_all();
        continue;
      end
      @(negedge clk);
    end

    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      for (int unsigned mshr = 0; mshr < NUM_MSHRS; mshr++) begin
        expect_true(!read_busy[bank][mshr], $sformatf(
                    "bank %0d read %0d never completed", bank, mshr));
      end
      for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
        expect_true(!write_busy[bank][entry], $sformatf(
                    "bank %0d write %0d never completed", bank, entry));
      end
    end
    $display("axi: %0d banks, %0d reads and %0d writes completed, %0d checks, %0d errors",
             NUM_BANKS, reads_done, writes_done, checks, errors);
    $display("axi: %0d request AWs went ahead of a walker AW, %0d walker AWs took their turn",
             request_first, work_first);
    $display("axi: %0d W beats with some strobe low", strobed_beats);
    if (reads_done < 100 || writes_done < 100) $fatal(1, "axi: too little traffic");
    if (strobed_beats < 20) $fatal(1, "axi: too few W beats with strobes low");
    // With one bank there is never a second AW to choose from
    if (NUM_BANKS > 1 && (request_first < 20 || work_first < 5)) begin
      $fatal(1, "axi: too few AWs of both kinds offered together");
    end
    if (errors != 0) $fatal(1, "axi: FAIL");
    $display("axi: PASS");
    $finish;
  end

  // Bank models: sample the last edge's handshakes, then drive the next cycle
  always @(posedge clk) begin
    if (rst_n) begin
      check_aw_priority();
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        ar_taken[bank] = banks.ar_valid[bank] && banks.ar_ready[bank];
        aw_taken[bank] = banks.aw_valid[bank] && banks.aw_ready[bank];
        if (ar_taken[bank]) begin
          read_busy[bank][banks.ar_id[bank]]  = 1'b1;
          read_line[bank][banks.ar_id[bank]]  = banks.ar_line[bank];
          read_beats[bank][banks.ar_id[bank]] = 0;
        end
        if (aw_taken[bank]) begin
          write_busy[bank][banks.aw_id[bank]] = 1'b1;
          w_queue[bank].push_back(banks.aw_line[bank]);
        end
        if (banks.w_valid[bank] && banks.w_ready[bank]) begin
          if (banks.w_last[bank]) begin
            void'(w_queue[bank].pop_front());
            w_beat[bank] = 0;
          end else begin
            w_beat[bank]++;
          end
        end
        if (banks.r_valid[bank] && banks.r_ready[bank]) begin
          expect_true(read_busy[bank][banks.r_id], $sformatf(
                      "bank %0d got R for idle MSHR %0d", bank, banks.r_id));
          expect_true(
              banks.r_data == read_beat(read_line[bank][banks.r_id], read_beats[bank][banks.r_id]),
              $sformatf(
              "bank %0d MSHR %0d beat %0d data", bank, banks.r_id, read_beats[bank][banks.r_id]));
          expect_true(banks.r_last == (read_beats[bank][banks.r_id] == BEATS_PER_LINE - 1),
                      $sformatf("bank %0d MSHR %0d last", bank, banks.r_id));
          read_beats[bank][banks.r_id]++;
          if (banks.r_last) begin
            read_busy[bank][banks.r_id] = 1'b0;
            reads_done++;
          end
        end
        if (banks.b_valid[bank]) begin
          expect_true(write_busy[bank][banks.b_id], $sformatf(
                      "bank %0d got B for idle entry %0d", bank, banks.b_id));
          write_busy[bank][banks.b_id] = 1'b0;
          writes_done++;
        end
      end
    end
  end

  // A request AW goes first unless a walker AW has already waited for WORK_AW_PASSES
  // request AWs, and a walker AW goes first only then
  function automatic void check_aw_priority();
    bit request_waiting;
    bit work_waiting;
    int taken;
    request_waiting = 1'b0;
    work_waiting = 1'b0;
    taken = -1;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (banks.aw_valid[bank] && banks.aw_work[bank]) work_waiting = 1'b1;
      if (banks.aw_valid[bank] && !banks.aw_work[bank]) request_waiting = 1'b1;
      if (banks.aw_valid[bank] && banks.aw_ready[bank]) taken = int'(bank);
    end
    if (taken < 0) return;
    if (banks.aw_work[taken]) begin
      expect_true(!request_waiting || work_passed == WORK_AW_PASSES, $sformatf(
                  "walker AW of bank %0d taken after %0d request AWs while a request AW waited",
                  taken, work_passed));
      if (request_waiting) work_first++;
      work_passed = 0;
    end else if (work_waiting) begin
      expect_true(work_passed < WORK_AW_PASSES, $sformatf(
                  "request AW of bank %0d taken after %0d had passed a waiting walker AW", taken,
                  work_passed));
      request_first++;
      work_passed++;
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        // A new AR or AW once the previous one was taken
        if (!banks.ar_valid[bank] || ar_taken[bank]) begin
          mshr_idx_t mshr;
          banks.ar_valid[bank] = 1'b0;
          mshr = mshr_idx_t'($urandom_range(NUM_MSHRS - 1));
          if (traffic && !read_busy[bank][mshr] && $urandom_range(3) == 0) begin
            banks.ar_valid[bank] = 1'b1;
            banks.ar_id[bank] = mshr;
            banks.ar_line[bank] = line_addr_t'({$urandom, bank[1:0]});
            read_busy[bank][mshr] = 1'b1;
          end
        end
        if (!banks.aw_valid[bank] || aw_taken[bank]) begin
          wb_idx_t entry;
          banks.aw_valid[bank] = 1'b0;
          entry = wb_idx_t'($urandom_range(WB_ENTRIES - 1));
          if (traffic && !write_busy[bank][entry] && $urandom_range(3) == 0) begin
            banks.aw_valid[bank] = 1'b1;
            banks.aw_id[bank] = entry;
            banks.aw_line[bank] = line_addr_t'({$urandom, bank[1:0]});
            banks.aw_work[bank] = $urandom_range(1) == 0;
            write_busy[bank][entry] = 1'b1;
          end
        end

        // W beats of the oldest accepted AW, with gaps
        banks.w_valid[bank] = w_queue[bank].size() != 0 && $urandom_range(3) != 0;
        if (w_queue[bank].size() != 0) begin
          banks.w_data[bank] = write_beat(w_queue[bank][0], w_beat[bank]);
          banks.w_strb[bank] = write_strobes(w_queue[bank][0], w_beat[bank]);
          banks.w_last[bank] = w_beat[bank] == BEATS_PER_LINE - 1;
        end
        banks.r_ready[bank] = $urandom_range(4) != 0;
      end
    end
  end

  // Memory model
  always @(posedge clk) begin
    if (rst_n) begin
      if (axi.arvalid && axi.arready) begin
        expect_true(
            axi.arlen == 3 && axi.arsize == 4 && axi.arburst == BURST_INCR &&
                    axi.arcache == 4'b0011 && axi.arprot == 3'b000,
            "AR attributes");
        expect_true(read_id_bank(axi.arid) < NUM_BANKS, "AR bank bits");
        mem_reads.push_back('{id: axi.arid, addr: axi.araddr, delay: $urandom_range(2, 20)});
      end
      if (axi.awvalid && axi.awready) begin
        expect_true(
            axi.awlen == 3 && axi.awsize == 4 && axi.awburst == BURST_INCR &&
                    axi.awcache == 4'b0011 && axi.awprot == 3'b000,
            "AW attributes");
        mem_aws.push_back('{id: axi.awid, addr: axi.awaddr, delay: 0});
      end
      // W may lead its AW, so beats wait here until their AW is known
      if (axi.wvalid && axi.wready) begin
        mem_w_data.push_back(axi.wdata);
        mem_w_strb.push_back(axi.wstrb);
        mem_w_last.push_back(axi.wlast);
      end
      while (mem_aws.size() != 0 && mem_w_data.size() != 0) begin
        expect_true(mem_w_data[0] == write_beat(
                    line_addr_t'(mem_aws[0].addr >> OFFSET_W), mem_w_beat), $sformatf(
                    "W beat %0d of AW %h", mem_w_beat, mem_aws[0].addr));
        expect_true(mem_w_strb[0] == write_strobes(
                    line_addr_t'(mem_aws[0].addr >> OFFSET_W), mem_w_beat), $sformatf(
                    "W strobes %h on beat %0d of AW %h", mem_w_strb[0], mem_w_beat,
                    mem_aws[0].addr));
        if (mem_w_strb[0] != '1) strobed_beats++;
        expect_true(mem_w_last[0] == (mem_w_beat == BEATS_PER_LINE - 1), "W last");
        void'(mem_w_data.pop_front());
        void'(mem_w_strb.pop_front());
        void'(mem_w_last.pop_front());
        mem_w_beat++;
        if (mem_w_beat == BEATS_PER_LINE) begin
          mem_bs.push_back('{id: mem_aws[0].id, addr: mem_aws[0].addr,
                           delay: $urandom_range(1, 15)});
          void'(mem_aws.pop_front());
          mem_w_beat = 0;
        end
      end
      expect_true(mem_w_data.size() <= BEATS_PER_LINE, "W ran more than one burst ahead of AW");
      if (axi.rvalid && axi.rready) begin
        mem_r_beat++;
        if (axi.rlast) begin
          void'(mem_reads.pop_front());
          mem_r_beat = 0;
        end
      end
      if (axi.bvalid && axi.bready) void'(mem_bs.pop_front());
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      axi.arready = $urandom_range(3) != 0;
      axi.awready = $urandom_range(3) != 0;
      axi.wready  = $urandom_range(3) != 0;
      foreach (mem_reads[index]) if (mem_reads[index].delay != 0) mem_reads[index].delay--;
      foreach (mem_bs[index]) if (mem_bs[index].delay != 0) mem_bs[index].delay--;

      // R and B in request order, holding a beat until it is taken
      if (!axi.rvalid || axi.rready) begin
        axi.rvalid = mem_reads.size() != 0 && mem_reads[0].delay == 0 && $urandom_range(3) != 0;
        if (mem_reads.size() != 0) begin
          axi.rid   = mem_reads[0].id;
          axi.rdata = read_beat(line_addr_t'(mem_reads[0].addr >> OFFSET_W), mem_r_beat);
          axi.rresp = RESP_OKAY;
          axi.rlast = mem_r_beat == BEATS_PER_LINE - 1;
        end
      end
      if (!axi.bvalid || axi.bready) begin
        axi.bvalid = mem_bs.size() != 0 && mem_bs[0].delay == 0;
        if (mem_bs.size() != 0) begin
          axi.bid   = mem_bs[0].id;
          axi.bresp = RESP_OKAY;
        end
      end
    end
  end

endmodule
