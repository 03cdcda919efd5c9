// AXI4 memory for the proofs, keeping only the watched byte
//
// Reads wait a free number of cycles and return their beats without interleaving, in
// any order across IDs. Writes take their W beats after the AW, in AW order, and answer
// B in that order. The watched byte is the only stored data, every other byte is free.
module fl2_fv_mem
  import fl2_pkg::*;
#(
    parameter int unsigned STALL_LIMIT = 4
) (
    input logic clk,
    input logic rst_n,

    input line_addr_t watch_line,
    input logic [OFFSET_W-1:0] watch_offset,

    // Free choices
    input logic choose_arready,
    input logic choose_start,
    input logic [MEM_ID_W-1:0] choose_rid,
    input logic choose_awready,
    input logic choose_wready,
    input logic choose_bvalid,
    input beat_data_t choose_beat,

    // AXI4 slave
    input logic arvalid,
    output logic arready,
    input logic [MEM_ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    output logic rvalid,
    input logic rready,
    output logic [MEM_ID_W-1:0] rid,
    output beat_data_t rdata,
    output logic [1:0] rresp,
    output logic rlast,
    input logic awvalid,
    output logic awready,
    input logic [MEM_ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic wvalid,
    output logic wready,
    input beat_data_t wdata,
    input logic [BEAT_BYTES-1:0] wstrb,
    input logic wlast,
    output logic bvalid,
    input logic bready,
    output logic [MEM_ID_W-1:0] bid,
    output logic [1:0] bresp,

    // Watched byte
    input logic [7:0] initial_value,
    output logic [7:0] value,
    output logic write_watched,
    output logic [7:0] write_value,
    output logic write_in_flight
);

  localparam int unsigned IDS = 1 << MEM_ID_W;
  localparam int unsigned WRITES = 2;

  logic [BEAT_IDX_W-1:0] watch_beat;
  logic [3:0] watch_lane;
  assign watch_beat = watch_offset[OFFSET_W-1-:BEAT_IDX_W];
  assign watch_lane = watch_offset[3:0];

  logic [7:0] value_q;

  // Reads, one entry per ID
  logic [IDS-1:0] rd_valid_q;
  line_addr_t [IDS-1:0] rd_line_q;
  logic burst_q;
  logic [MEM_ID_W-1:0] burst_id_q;
  logic [BEAT_IDX_W-1:0] beat_q;
  logic start;
  logic r_fire;

  assign arready = choose_arready;
  assign start = !burst_q && choose_start && rd_valid_q[choose_rid];
  assign rvalid = burst_q;
  assign rid = burst_id_q;
  assign rresp = RESP_OKAY;
  assign rlast = beat_q == BEAT_IDX_W'(BEATS_PER_LINE - 1);
  assign r_fire = rvalid && rready;

  always_comb begin
    rdata = choose_beat;
    if (rd_line_q[burst_id_q] == watch_line && beat_q == watch_beat) begin
      rdata[watch_lane*8+:8] = value_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q <= '0;
      rd_line_q <= '0;
      burst_q <= 1'b0;
      burst_id_q <= '0;
      beat_q <= '0;
    end else begin
      if (arvalid && arready) begin
        rd_valid_q[arid] <= 1'b1;
        rd_line_q[arid]  <= addr_line(araddr);
      end
      if (start) begin
        burst_q <= 1'b1;
        burst_id_q <= choose_rid;
        beat_q <= '0;
      end
      if (r_fire) begin
        beat_q <= beat_q + 1'b1;
        if (rlast) begin
          burst_q <= 1'b0;
          rd_valid_q[burst_id_q] <= 1'b0;
        end
      end
    end
  end

  // Writes in AW order
  logic [WRITES-1:0] wr_valid_q;
  logic [WRITES-1:0] wr_data_done_q;
  logic [MEM_ID_W-1:0] wr_id_q[WRITES];
  line_addr_t wr_line_q[WRITES];
  logic wr_head_q;
  logic wr_data_q;
  logic wr_tail_q;
  logic [BEAT_IDX_W-1:0] w_beat_q;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign awready = choose_awready && !wr_valid_q[wr_tail_q];
  assign aw_fire = awvalid && awready;
  assign wready = choose_wready && wr_valid_q[wr_data_q] && !wr_data_done_q[wr_data_q];
  assign w_fire = wvalid && wready;
  assign bvalid = wr_valid_q[wr_head_q] && wr_data_done_q[wr_head_q] && choose_bvalid;
  assign bid = wr_id_q[wr_head_q];
  assign bresp = RESP_OKAY;
  assign b_fire = bvalid && bready;

  assign write_watched = w_fire && wr_line_q[wr_data_q] == watch_line && w_beat_q == watch_beat &&
      wstrb[watch_lane];
  assign write_value = wdata[watch_lane*8+:8];
  assign write_in_flight = (wr_valid_q[0] && wr_line_q[0] == watch_line) ||
      (wr_valid_q[1] && wr_line_q[1] == watch_line);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_q <= '0;
      wr_data_done_q <= '0;
      wr_head_q <= 1'b0;
      wr_data_q <= 1'b0;
      wr_tail_q <= 1'b0;
      w_beat_q <= '0;
      for (int unsigned i = 0; i < WRITES; i++) begin
        wr_id_q[i]   <= '0;
        wr_line_q[i] <= '0;
      end
    end else begin
      if (aw_fire) begin
        wr_valid_q[wr_tail_q] <= 1'b1;
        wr_data_done_q[wr_tail_q] <= 1'b0;
        wr_id_q[wr_tail_q] <= awid;
        wr_line_q[wr_tail_q] <= addr_line(awaddr);
        wr_tail_q <= !wr_tail_q;
      end
      if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
        if (wlast) begin
          wr_data_done_q[wr_data_q] <= 1'b1;
          wr_data_q <= !wr_data_q;
        end
      end
      if (b_fire) begin
        wr_valid_q[wr_head_q] <= 1'b0;
        wr_head_q <= !wr_head_q;
      end
    end
  end

  // Watched byte, kept across the reset like real memory
  logic initialised_q = 1'b0;

  always_ff @(posedge clk) begin
    initialised_q <= 1'b1;
    if (!initialised_q) value_q <= initial_value;
    else if (write_watched) value_q <= write_value;
  end

  assign value = value_q;

  // Environment bounds
  logic [3:0] r_wait_q;
  logic [3:0] r_stall_q;
  logic [3:0] b_wait_q;
  logic [3:0] ar_stall_q;
  logic [3:0] aw_stall_q;
  logic [3:0] w_stall_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_wait_q   <= '0;
      ar_stall_q <= '0;
      aw_stall_q <= '0;
      w_stall_q  <= '0;
      b_wait_q   <= '0;
    end else begin
      r_wait_q <= (rd_valid_q != '0 && !burst_q && !start) ? r_wait_q + 1'b1 : '0;
      ar_stall_q <= (arvalid && !arready) ? ar_stall_q + 1'b1 : '0;
      aw_stall_q <= (awvalid && !awready && !wr_valid_q[wr_tail_q]) ? aw_stall_q + 1'b1 : '0;
      w_stall_q <= (wvalid && !wready && wr_valid_q[wr_data_q] && !wr_data_done_q[wr_data_q]) ?
          w_stall_q + 1'b1 : '0;
      b_wait_q <= (wr_valid_q[wr_head_q] && wr_data_done_q[wr_head_q] && !bvalid) ?
          b_wait_q + 1'b1 : '0;
    end
  end

  // AXI lets a slave take any time, so the proofs of progress bound it here
  always @(posedge clk) begin
    if (rst_n) begin
      assume (r_wait_q < 4'(STALL_LIMIT));
      assume (ar_stall_q < 4'(STALL_LIMIT));
      assume (aw_stall_q < 4'(STALL_LIMIT));
      assume (w_stall_q < 4'(STALL_LIMIT));
      assume (b_wait_q < 4'(STALL_LIMIT));
    end
  end

  // A pending read answers an ID it holds, so the choice of ID is not left idle
  always @(posedge clk) begin
    if (rst_n && choose_start && !burst_q) assume (rd_valid_q[choose_rid]);
  end

endmodule
