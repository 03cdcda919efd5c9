// Assertions on the AXI4 master, bound into fl2_axi_master
module fl2_axi_master_sva
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic arvalid,
    input logic arready,
    input logic [MEM_ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic awvalid,
    input logic awready,
    input logic [MEM_ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic wvalid,
    input logic wready,
    input beat_data_t wdata,
    input logic [BEAT_BYTES-1:0] wstrb,
    input logic wlast,
    input logic [NUM_BANKS-1:0] bank_ar_ready,
    input logic [NUM_BANKS-1:0] bank_aw_valid,
    input logic [NUM_BANKS-1:0] bank_aw_work,
    input logic [NUM_BANKS-1:0] bank_aw_ready,
    input logic [NUM_BANKS-1:0] bank_w_ready,
    input logic [NUM_BANKS-1:0] bank_r_valid,
    input logic [NUM_BANKS-1:0] bank_b_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // No valid out of reset
  assert property (disable iff (1'b0) !rst_n |=> !arvalid && !awvalid && !wvalid)
  else $error("AXI valid asserted right after a reset cycle");

  // Valid and payload hold until the handshake
  assert property (arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("AR changed before its handshake");

  assert property (awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("AW changed before its handshake");

  assert property (wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else $error("W changed before its handshake");

  // Full lines
  assert property (arvalid |-> arlen == 8'(BEATS_PER_LINE - 1) && araddr[OFFSET_W-1:0] == '0)
  else $error("AR is not one full line");

  assert property (awvalid |-> awlen == 8'(BEATS_PER_LINE - 1) && awaddr[OFFSET_W-1:0] == '0)
  else $error("AW is not one full line");

  // Four W beats per AW, and W runs at most one burst ahead of AW
  logic [BEAT_IDX_W-1:0] w_beat;
  int unsigned aw_count;
  int unsigned w_burst_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat <= '0;
      aw_count <= 0;
      w_burst_count <= 0;
    end else begin
      if (wvalid && wready) begin
        w_beat <= wlast ? '0 : w_beat + 1'b1;
        if (wlast) w_burst_count <= w_burst_count + 1;
      end
      if (awvalid && awready) aw_count <= aw_count + 1;
    end
  end

  assert property (wvalid && wready |-> wlast == (w_beat == BEAT_IDX_W'(BEATS_PER_LINE - 1)))
  else $error("W burst of the wrong length");

  assert property (w_burst_count <= aw_count + 1)
  else $error("more W bursts than AW requests");

  // At most one bank served per channel and cycle
  assert property ($onehot0(bank_ar_ready) && $onehot0(bank_aw_ready) && $onehot0(bank_w_ready))
  else $error("two banks granted on one channel");

  assert property ($onehot0(bank_r_valid) && $onehot0(bank_b_valid))
  else $error("a response routed to two banks");

  // Request write-backs ahead of walker ones, with at most four passing a waiting walker AW
  logic walker_offered;
  logic request_offered;
  logic walker_granted;
  logic request_granted;
  int unsigned walker_passes;

  assign walker_offered  = (bank_aw_valid & bank_aw_work) != '0;
  assign request_offered = (bank_aw_valid & ~bank_aw_work) != '0;
  assign walker_granted  = (bank_aw_ready & bank_aw_work) != '0;
  assign request_granted = (bank_aw_ready & ~bank_aw_work) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walker_passes <= 0;
    end else if (walker_granted) begin
      walker_passes <= 0;
    end else if (request_granted && walker_offered) begin
      walker_passes <= walker_passes + 1;
    end
  end

  assert property ((bank_aw_ready & ~bank_aw_valid) == '0)
  else $error("AW granted to a bank that offers none");

  assert property (walker_granted && request_offered |-> walker_passes >= WORK_AW_PASSES)
  else $error("walker AW granted over a request AW after %0d passes", walker_passes);

  assert property (request_granted && walker_offered |-> walker_passes < WORK_AW_PASSES)
  else $error("request AW granted while a walker AW had waited for %0d", walker_passes);

endmodule

bind fl2_axi_master fl2_axi_master_sva u_axi_master_sva (
    .clk(clk),
    .rst_n(rst_n),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .arid(axi.arid),
    .araddr(axi.araddr),
    .arlen(axi.arlen),
    .arsize(axi.arsize),
    .arburst(axi.arburst),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid(axi.awid),
    .awaddr(axi.awaddr),
    .awlen(axi.awlen),
    .awsize(axi.awsize),
    .awburst(axi.awburst),
    .wvalid(axi.wvalid),
    .wready(axi.wready),
    .wdata(axi.wdata),
    .wstrb(axi.wstrb),
    .wlast(axi.wlast),
    .bank_ar_ready(banks.ar_ready),
    .bank_aw_valid(banks.aw_valid),
    .bank_aw_work(banks.aw_work),
    .bank_aw_ready(banks.aw_ready),
    .bank_w_ready(banks.w_ready),
    .bank_r_valid(banks.r_valid),
    .bank_b_valid(banks.b_valid)
);
