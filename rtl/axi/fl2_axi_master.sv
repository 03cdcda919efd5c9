// AXI4 master shared by every bank
//
// Banks take turns round-robin on AR and on AW. Each address is registered before it
// goes out, W beats follow the AW order through a small queue of bank numbers, and R
// and B are routed back by the bank bits of their ID.
module fl2_axi_master
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    fl2_mem_bus_if.master banks,
    fl2_axi_if.master axi
);

  localparam int unsigned W_QUEUE_DEPTH = 2 * NUM_BANKS * WB_ENTRIES;
  localparam int unsigned W_QUEUE_W = $clog2(W_QUEUE_DEPTH);

  // Bank field of an ID
  function automatic bank_idx_t id_bank(logic [MEM_ID_W-1:0] id, int unsigned low_bits);
    if (NUM_BANKS > 1) return bank_idx_t'(id >> low_bits);
    return '0;
  endfunction

  function automatic logic [MEM_ID_W-1:0] make_id(bank_idx_t bank, logic [MEM_ID_W-1:0] low,
                                                  int unsigned low_bits);
    if (NUM_BANKS > 1) return MEM_ID_W'((MEM_ID_W'(bank) << low_bits) | low);
    return low;
  endfunction

  // Round-robin pick
  function automatic bank_idx_t rr_pick(logic [NUM_BANKS-1:0] request, bank_idx_t last);
    bank_idx_t candidate;
    rr_pick = last;
    for (int unsigned step = 1; step <= NUM_BANKS; step++) begin
      candidate = (NUM_BANKS > 1) ? last + bank_idx_t'(step) : '0;
      if (request[candidate]) return candidate;
    end
  endfunction

  // Read address
  bank_idx_t ar_last;
  bank_idx_t ar_pick;
  logic ar_take;

  assign ar_pick = rr_pick(banks.ar_valid, ar_last);
  assign ar_take = (|banks.ar_valid) && (!axi.arvalid || axi.arready);

  always_comb begin
    banks.ar_ready = '0;
    banks.ar_ready[ar_pick] = ar_take;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.arvalid <= 1'b0;
      ar_last <= bank_idx_t'(NUM_BANKS - 1);
    end else if (ar_take) begin
      axi.arvalid <= 1'b1;
      ar_last <= ar_pick;
    end else if (axi.arready) begin
      axi.arvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      axi.arid   <= make_id(ar_pick, MEM_ID_W'(banks.ar_id[ar_pick]), MSHR_W);
      axi.araddr <= {banks.ar_line[ar_pick], {OFFSET_W{1'b0}}};
    end
  end

  assign axi.arlen   = 8'(BEATS_PER_LINE - 1);
  assign axi.arsize  = 3'($clog2(BEAT_BYTES));
  assign axi.arburst = BURST_INCR;
  assign axi.arcache = 4'b0011;
  assign axi.arprot  = 3'b000;

  // Read data routing
  bank_idx_t r_bank;

  assign r_bank = id_bank(axi.rid, MSHR_W);
  assign banks.r_id = mshr_idx_t'(axi.rid);
  assign banks.r_data = axi.rdata;
  assign banks.r_resp = axi.rresp;
  assign banks.r_last = axi.rlast;
  assign axi.rready = banks.r_ready[r_bank];

  always_comb begin
    banks.r_valid = '0;
    banks.r_valid[r_bank] = axi.rvalid;
  end

  // Write address
  bank_idx_t aw_last;
  bank_idx_t aw_pick;
  logic aw_take;
  logic [W_QUEUE_W:0] w_count;
  bank_idx_t w_queue[W_QUEUE_DEPTH];
  logic [W_QUEUE_W-1:0] w_head;
  logic [W_QUEUE_W-1:0] w_tail;
  logic w_push;
  logic w_pop;

  assign aw_pick = rr_pick(banks.aw_valid, aw_last);
  assign aw_take = (|banks.aw_valid) && (!axi.awvalid || axi.awready)
      && (w_count < (W_QUEUE_W + 1)'(W_QUEUE_DEPTH));

  always_comb begin
    banks.aw_ready = '0;
    banks.aw_ready[aw_pick] = aw_take;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.awvalid <= 1'b0;
      aw_last <= bank_idx_t'(NUM_BANKS - 1);
    end else if (aw_take) begin
      axi.awvalid <= 1'b1;
      aw_last <= aw_pick;
    end else if (axi.awready) begin
      axi.awvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      axi.awid   <= make_id(aw_pick, MEM_ID_W'(banks.aw_id[aw_pick]), WB_W);
      axi.awaddr <= {banks.aw_line[aw_pick], {OFFSET_W{1'b0}}};
    end
  end

  assign axi.awlen = 8'(BEATS_PER_LINE - 1);
  assign axi.awsize = 3'($clog2(BEAT_BYTES));
  assign axi.awburst = BURST_INCR;
  assign axi.awcache = 4'b0011;
  assign axi.awprot = 3'b000;

  // W order queue
  assign w_push = aw_take;
  assign w_pop = axi.wvalid && axi.wready && axi.wlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_head  <= '0;
      w_tail  <= '0;
      w_count <= '0;
    end else begin
      if (w_push) begin
        w_tail <= (w_tail == W_QUEUE_W'(W_QUEUE_DEPTH - 1)) ? '0 : w_tail + 1'b1;
      end
      if (w_pop) begin
        w_head <= (w_head == W_QUEUE_W'(W_QUEUE_DEPTH - 1)) ? '0 : w_head + 1'b1;
      end
      w_count <= w_count + (W_QUEUE_W + 1)'(w_push) - (W_QUEUE_W + 1)'(w_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (w_push) begin
      w_queue[w_tail] <= aw_pick;
    end
  end

  // Write data, registered
  bank_idx_t w_bank;
  logic w_take;

  assign w_bank = w_queue[w_head];
  assign w_take = (w_count != '0) && banks.w_valid[w_bank] && (!axi.wvalid || axi.wready)
      && !(axi.wvalid && axi.wlast);

  always_comb begin
    banks.w_ready = '0;
    banks.w_ready[w_bank] = w_take;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.wvalid <= 1'b0;
    end else if (w_take) begin
      axi.wvalid <= 1'b1;
    end else if (axi.wready) begin
      axi.wvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      axi.wdata <= banks.w_data[w_bank];
      axi.wlast <= banks.w_last[w_bank];
    end
  end

  assign axi.wstrb = '1;

  // Write response routing
  bank_idx_t b_bank;

  assign b_bank = id_bank(axi.bid, WB_W);
  assign banks.b_id = wb_idx_t'(axi.bid);
  assign banks.b_resp = axi.bresp;
  assign axi.bready = 1'b1;

  always_comb begin
    banks.b_valid = '0;
    banks.b_valid[b_bank] = axi.bvalid;
  end

endmodule
