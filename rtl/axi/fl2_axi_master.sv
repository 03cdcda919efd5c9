// AXI4 master shared by every bank for fills and write-backs
//
// AR and AW each take one bank per cycle in round-robin order into an output register,
// and every accepted AW queues its bank number so that W beats leave in AW order. AW
// serves request write-backs ahead of way-walker ones. R beats pass through a two-entry
// buffer and B through a register, both routed back by the bank bits of the ID. All AXI
// outputs come from flops.
module fl2_axi_master
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    fl2_mem_bus_if.master banks,
    fl2_axi_if.master axi
);

  localparam int unsigned W_ORDER_DEPTH = 4;
  localparam int unsigned W_ORDER_W = $clog2(W_ORDER_DEPTH);
  localparam int unsigned R_BUFFER_DEPTH = 2;
  localparam logic [7:0] LINE_LEN = 8'(BEATS_PER_LINE - 1);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(BEAT_BYTES));
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  typedef logic [MEM_ID_W-1:0] mem_id_t;

  typedef struct packed {
    mem_id_t id;
    beat_data_t data;
    logic [1:0] resp;
    logic last;
  } r_beat_t;

  // Round-robin pick after the previous winner, relying on a power-of-two bank count
  function automatic bank_idx_t next_bank(logic [NUM_BANKS-1:0] request, bank_idx_t previous);
    bank_idx_t winner;
    bank_idx_t candidate;
    if (NUM_BANKS == 1) return '0;
    winner = previous;
    for (int unsigned step = NUM_BANKS; step >= 1; step--) begin
      candidate = previous + bank_idx_t'(step);
      if (request[candidate]) winner = candidate;
    end
    return winner;
  endfunction

  // IDs carry the bank above the MSHR or write-back entry number
  function automatic mem_id_t read_id(bank_idx_t bank, mshr_idx_t mshr);
    if (NUM_BANKS == 1) return mem_id_t'(mshr);
    return mem_id_t'((32'(bank) << MSHR_W) | 32'(mshr));
  endfunction

  function automatic mem_id_t write_id(bank_idx_t bank, wb_idx_t entry);
    if (NUM_BANKS == 1) return mem_id_t'(entry);
    return mem_id_t'((32'(bank) << WB_W) | 32'(entry));
  endfunction

  function automatic bank_idx_t read_bank(mem_id_t id);
    if (NUM_BANKS == 1) return '0;
    return bank_idx_t'(32'(id) >> MSHR_W);
  endfunction

  function automatic bank_idx_t write_bank(mem_id_t id);
    if (NUM_BANKS == 1) return '0;
    return bank_idx_t'(32'(id) >> WB_W);
  endfunction

  // AR
  logic ar_load;
  bank_idx_t ar_winner;
  bank_idx_t ar_previous;
  logic arvalid;
  mem_id_t arid;
  line_addr_t ar_line;

  assign ar_load   = !arvalid || axi.arready;
  assign ar_winner = next_bank(banks.ar_valid, ar_previous);

  always_comb begin
    banks.ar_ready = '0;
    banks.ar_ready[ar_winner] = ar_load && banks.ar_valid[ar_winner];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      ar_previous <= bank_idx_t'(NUM_BANKS - 1);
    end else if (ar_load) begin
      arvalid <= |banks.ar_valid;
      if (|banks.ar_valid) begin
        ar_previous <= ar_winner;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load && |banks.ar_valid) begin
      arid <= read_id(ar_winner, banks.ar_id[ar_winner]);
      ar_line <= banks.ar_line[ar_winner];
    end
  end

  assign axi.arvalid = arvalid;
  assign axi.arid = arid;
  assign axi.araddr = {ar_line, OFFSET_W'(0)};
  assign axi.arlen = LINE_LEN;
  assign axi.arsize = BEAT_SIZE;
  assign axi.arburst = BURST_INCR;
  assign axi.arcache = CACHE_MODIFIABLE;
  assign axi.arprot = 3'b000;

  // AW, with the bank order kept for W
  localparam int unsigned PASSES_W = $clog2(WORK_AW_PASSES + 1);

  logic aw_load;
  logic aw_take;
  logic [NUM_BANKS-1:0] aw_request;
  logic [NUM_BANKS-1:0] aw_walk;
  logic work_turn;
  logic [PASSES_W-1:0] work_passed;
  bank_idx_t aw_winner;
  bank_idx_t aw_previous;
  logic awvalid;
  mem_id_t awid;
  line_addr_t aw_line;

  bank_idx_t w_order[W_ORDER_DEPTH];
  logic [W_ORDER_W:0] w_order_count;
  logic [W_ORDER_W-1:0] w_order_head;
  logic [W_ORDER_W-1:0] w_order_tail;
  logic w_order_pop;

  // A walker AW waits for at most WORK_AW_PASSES request AWs
  assign aw_request = banks.aw_valid & ~banks.aw_work;
  assign aw_walk = banks.aw_valid & banks.aw_work;
  assign work_turn = aw_walk != '0
      && (aw_request == '0 || work_passed == PASSES_W'(WORK_AW_PASSES));

  assign aw_load   = !awvalid || axi.awready;
  assign aw_winner = next_bank(work_turn ? aw_walk : aw_request, aw_previous);
  assign aw_take   = aw_load && |banks.aw_valid && w_order_count != (W_ORDER_W + 1)'(W_ORDER_DEPTH);

  always_comb begin
    banks.aw_ready = '0;
    banks.aw_ready[aw_winner] = aw_take;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      aw_previous <= bank_idx_t'(NUM_BANKS - 1);
      work_passed <= '0;
    end else if (aw_load) begin
      awvalid <= aw_take;
      if (aw_take) begin
        aw_previous <= aw_winner;
        if (work_turn) begin
          work_passed <= '0;
        end else if (aw_walk != '0) begin
          work_passed <= work_passed + PASSES_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      awid <= write_id(aw_winner, banks.aw_id[aw_winner]);
      aw_line <= banks.aw_line[aw_winner];
    end
  end

  assign axi.awvalid = awvalid;
  assign axi.awid = awid;
  assign axi.awaddr = {aw_line, OFFSET_W'(0)};
  assign axi.awlen = LINE_LEN;
  assign axi.awsize = BEAT_SIZE;
  assign axi.awburst = BURST_INCR;
  assign axi.awcache = CACHE_MODIFIABLE;
  assign axi.awprot = 3'b000;

  // W order queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_order_count <= '0;
      w_order_head  <= '0;
      w_order_tail  <= '0;
    end else begin
      if (aw_take) begin
        w_order_tail <= w_order_tail + 1'b1;
      end
      if (w_order_pop) begin
        w_order_head <= w_order_head + 1'b1;
      end
      w_order_count <= w_order_count + (W_ORDER_W + 1)'(aw_take) - (W_ORDER_W + 1)'(w_order_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      w_order[w_order_tail] <= aw_winner;
    end
  end

  // W beats from the bank at the head of the order
  logic w_load;
  logic w_take;
  bank_idx_t w_bank;
  logic wvalid;
  beat_data_t wdata;
  logic [BEAT_BYTES-1:0] wstrb;
  logic wlast;

  assign w_bank = w_order[w_order_head];
  assign w_load = !wvalid || axi.wready;
  assign w_take = w_load && w_order_count != '0 && banks.w_valid[w_bank];
  assign w_order_pop = w_take && banks.w_last[w_bank];

  always_comb begin
    banks.w_ready = '0;
    banks.w_ready[w_bank] = w_take;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
    end else if (w_load) begin
      wvalid <= w_take;
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      wdata <= banks.w_data[w_bank];
      wstrb <= banks.w_strb[w_bank];
      wlast <= banks.w_last[w_bank];
    end
  end

  assign axi.wvalid = wvalid;
  assign axi.wdata  = wdata;
  assign axi.wstrb  = wstrb;
  assign axi.wlast  = wlast;

  // R buffer
  r_beat_t r_buffer[R_BUFFER_DEPTH];
  logic [1:0] r_count;
  logic r_head;
  logic r_tail;
  logic r_push;
  logic r_pop;
  logic rready;
  bank_idx_t r_bank;

  assign r_push = axi.rvalid && rready;
  assign r_bank = read_bank(r_buffer[r_head].id);
  assign r_pop  = r_count != '0 && banks.r_ready[r_bank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_count <= '0;
      r_head  <= 1'b0;
      r_tail  <= 1'b0;
      rready  <= 1'b0;
    end else begin
      if (r_push) begin
        r_tail <= !r_tail;
      end
      if (r_pop) begin
        r_head <= !r_head;
      end
      r_count <= r_count + 2'(r_push) - 2'(r_pop);
      rready  <= (r_count + 2'(r_push) - 2'(r_pop)) < 2'(R_BUFFER_DEPTH);
    end
  end

  always_ff @(posedge clk) begin
    if (r_push) begin
      r_buffer[r_tail] <= '{id: axi.rid, data: axi.rdata, resp: axi.rresp, last: axi.rlast};
    end
  end

  assign axi.rready = rready;

  always_comb begin
    banks.r_valid = '0;
    banks.r_valid[r_bank] = r_count != '0;
  end

  assign banks.r_id   = mshr_idx_t'(r_buffer[r_head].id);
  assign banks.r_data = r_buffer[r_head].data;
  assign banks.r_resp = r_buffer[r_head].resp;
  assign banks.r_last = r_buffer[r_head].last;

  // B register, always accepted by the banks
  logic bready;
  logic b_valid;
  mem_id_t b_id;
  logic [1:0] b_resp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bready  <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      bready  <= 1'b1;
      b_valid <= axi.bvalid && bready;
    end
  end

  always_ff @(posedge clk) begin
    if (axi.bvalid && bready) begin
      b_id   <= axi.bid;
      b_resp <= axi.bresp;
    end
  end

  assign axi.bready = bready;

  always_comb begin
    banks.b_valid = '0;
    banks.b_valid[write_bank(b_id)] = b_valid;
  end

  assign banks.b_id   = wb_idx_t'(b_id);
  assign banks.b_resp = b_resp;

endmodule
