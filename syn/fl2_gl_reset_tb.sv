// Reset of the synthesized netlist from all-X flops, run in Icarus with the IHP cell models
`timescale 1ns / 1ps
module fl2_gl_reset_tb;

`ifdef FL2_CFG_SMALL
  localparam int NUM_CORES = 2;
  localparam int SETS_PER_BANK = 128;
  localparam int MEM_ID_W = 4;
`else
  localparam int NUM_CORES = 4;
  localparam int SETS_PER_BANK = 64;
  localparam int MEM_ID_W = 6;
`endif
  localparam int ACE_ID_W = 4;
  localparam int ADDR_W = 32;
  localparam int BEAT_W = 128;
  localparam int BEAT_BYTES = 16;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // The ready outputs must rise within this many cycles of the reset release
  localparam int INIT_CYCLES = SETS_PER_BANK + 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [NUM_CORES-1:0] ace_arvalid;
  logic [NUM_CORES-1:0] ace_arready;
  logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_arid;
  logic [NUM_CORES-1:0][ADDR_W-1:0] ace_araddr;
  logic [NUM_CORES-1:0][8-1:0] ace_arlen;
  logic [NUM_CORES-1:0][3-1:0] ace_arsize;
  logic [NUM_CORES-1:0][2-1:0] ace_arburst;
  logic [NUM_CORES-1:0] ace_arlock;
  logic [NUM_CORES-1:0][4-1:0] ace_arcache;
  logic [NUM_CORES-1:0][3-1:0] ace_arprot;
  logic [NUM_CORES-1:0][4-1:0] ace_arsnoop;
  logic [NUM_CORES-1:0][2-1:0] ace_ardomain;
  logic [NUM_CORES-1:0][2-1:0] ace_arbar;
  logic [NUM_CORES-1:0] ace_rvalid;
  logic [NUM_CORES-1:0] ace_rready;
  logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_rid;
  logic [NUM_CORES-1:0][BEAT_W-1:0] ace_rdata;
  logic [NUM_CORES-1:0][4-1:0] ace_rresp;
  logic [NUM_CORES-1:0] ace_rlast;
  logic [NUM_CORES-1:0] ace_rack;
  logic [NUM_CORES-1:0] ace_awvalid;
  logic [NUM_CORES-1:0] ace_awready;
  logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_awid;
  logic [NUM_CORES-1:0][ADDR_W-1:0] ace_awaddr;
  logic [NUM_CORES-1:0][8-1:0] ace_awlen;
  logic [NUM_CORES-1:0][3-1:0] ace_awsize;
  logic [NUM_CORES-1:0][2-1:0] ace_awburst;
  logic [NUM_CORES-1:0] ace_awlock;
  logic [NUM_CORES-1:0][4-1:0] ace_awcache;
  logic [NUM_CORES-1:0][3-1:0] ace_awprot;
  logic [NUM_CORES-1:0][3-1:0] ace_awsnoop;
  logic [NUM_CORES-1:0][2-1:0] ace_awdomain;
  logic [NUM_CORES-1:0][2-1:0] ace_awbar;
  logic [NUM_CORES-1:0] ace_wvalid;
  logic [NUM_CORES-1:0] ace_wready;
  logic [NUM_CORES-1:0][BEAT_W-1:0] ace_wdata;
  logic [NUM_CORES-1:0][BEAT_BYTES-1:0] ace_wstrb;
  logic [NUM_CORES-1:0] ace_wlast;
  logic [NUM_CORES-1:0] ace_bvalid;
  logic [NUM_CORES-1:0] ace_bready;
  logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_bid;
  logic [NUM_CORES-1:0][2-1:0] ace_bresp;
  logic [NUM_CORES-1:0] ace_wack;
  logic [NUM_CORES-1:0] ace_acvalid;
  logic [NUM_CORES-1:0] ace_acready;
  logic [NUM_CORES-1:0][ADDR_W-1:0] ace_acaddr;
  logic [NUM_CORES-1:0][4-1:0] ace_acsnoop;
  logic [NUM_CORES-1:0][3-1:0] ace_acprot;
  logic [NUM_CORES-1:0] ace_crvalid;
  logic [NUM_CORES-1:0] ace_crready;
  logic [NUM_CORES-1:0][5-1:0] ace_crresp;
  logic [NUM_CORES-1:0] ace_cdvalid;
  logic [NUM_CORES-1:0] ace_cdready;
  logic [NUM_CORES-1:0][BEAT_W-1:0] ace_cddata;
  logic [NUM_CORES-1:0] ace_cdlast;
  logic mem_arvalid;
  logic mem_arready;
  logic [MEM_ID_W-1:0] mem_arid;
  logic [ADDR_W-1:0] mem_araddr;
  logic [8-1:0] mem_arlen;
  logic [3-1:0] mem_arsize;
  logic [2-1:0] mem_arburst;
  logic [4-1:0] mem_arcache;
  logic [3-1:0] mem_arprot;
  logic mem_rvalid;
  logic mem_rready;
  logic [MEM_ID_W-1:0] mem_rid;
  logic [BEAT_W-1:0] mem_rdata;
  logic [2-1:0] mem_rresp;
  logic mem_rlast;
  logic mem_awvalid;
  logic mem_awready;
  logic [MEM_ID_W-1:0] mem_awid;
  logic [ADDR_W-1:0] mem_awaddr;
  logic [8-1:0] mem_awlen;
  logic [3-1:0] mem_awsize;
  logic [2-1:0] mem_awburst;
  logic [4-1:0] mem_awcache;
  logic [3-1:0] mem_awprot;
  logic mem_wvalid;
  logic mem_wready;
  logic [BEAT_W-1:0] mem_wdata;
  logic [BEAT_BYTES-1:0] mem_wstrb;
  logic mem_wlast;
  logic mem_bvalid;
  logic mem_bready;
  logic [MEM_ID_W-1:0] mem_bid;
  logic [2-1:0] mem_bresp;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W/8-1:0] apb_pstrb;
  logic [3-1:0] apb_pprot;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq_corrected;
  logic irq_uncorrectable;
  logic irq_fatal;
  logic irq_maint;

  fl2_top u_dut (.*);

  always #6.25 clk = ~clk;

  int unsigned unknown = 0;
  int unsigned checks = 0;
  int ready_cycle = -1;

  task automatic check(input string name, input logic [NUM_CORES-1:0] value, input int cycle);
    checks++;
    if ((^value) === 1'bx) begin
      unknown++;
      $display("cycle %0d: %s is %b", cycle, name, value);
    end
  endtask

  // Every valid, ready and interrupt output
  task automatic check_controls(input int cycle);
    check("ace_arready", ace_arready, cycle);
    check("ace_rvalid", ace_rvalid, cycle);
    check("ace_awready", ace_awready, cycle);
    check("ace_wready", ace_wready, cycle);
    check("ace_bvalid", ace_bvalid, cycle);
    check("ace_acvalid", ace_acvalid, cycle);
    check("ace_crready", ace_crready, cycle);
    check("ace_cdready", ace_cdready, cycle);
    check("mem_arvalid", NUM_CORES'(mem_arvalid), cycle);
    check("mem_rready", NUM_CORES'(mem_rready), cycle);
    check("mem_awvalid", NUM_CORES'(mem_awvalid), cycle);
    check("mem_wvalid", NUM_CORES'(mem_wvalid), cycle);
    check("mem_bready", NUM_CORES'(mem_bready), cycle);
    check("apb_pready", NUM_CORES'(apb_pready), cycle);
    check("irq_corrected", NUM_CORES'(irq_corrected), cycle);
    check("irq_uncorrectable", NUM_CORES'(irq_uncorrectable), cycle);
    check("irq_fatal", NUM_CORES'(irq_fatal), cycle);
    check("irq_maint", NUM_CORES'(irq_maint), cycle);
  endtask

  // Idle inputs, with every ready input high
  initial begin
    ace_arvalid = '0;
    ace_arid = '0;
    ace_araddr = '0;
    ace_arlen = '0;
    ace_arsize = '0;
    ace_arburst = '0;
    ace_arlock = '0;
    ace_arcache = '0;
    ace_arprot = '0;
    ace_arsnoop = '0;
    ace_ardomain = '0;
    ace_arbar = '0;
    ace_rready = '1;
    ace_rack = '0;
    ace_awvalid = '0;
    ace_awid = '0;
    ace_awaddr = '0;
    ace_awlen = '0;
    ace_awsize = '0;
    ace_awburst = '0;
    ace_awlock = '0;
    ace_awcache = '0;
    ace_awprot = '0;
    ace_awsnoop = '0;
    ace_awdomain = '0;
    ace_awbar = '0;
    ace_wvalid = '0;
    ace_wdata = '0;
    ace_wstrb = '0;
    ace_wlast = '0;
    ace_bready = '1;
    ace_wack = '0;
    ace_acready = '1;
    ace_crvalid = '0;
    ace_crresp = '0;
    ace_cdvalid = '0;
    ace_cddata = '0;
    ace_cdlast = '0;
    mem_arready = '1;
    mem_rvalid = '0;
    mem_rid = '0;
    mem_rdata = '0;
    mem_rresp = '0;
    mem_rlast = '0;
    mem_awready = '1;
    mem_wready = '1;
    mem_bvalid = '0;
    mem_bid = '0;
    mem_bresp = '0;
    apb_psel = '0;
    apb_penable = '0;
    apb_pwrite = '0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
  end

  // One sampled low level of rst_n resets the block, so reset is held for one edge only.
  // +no_reset leaves rst_n high throughout, to show that the checks catch unknown outputs.
  initial begin
    if ($test$plusargs("no_reset")) rst_n = 1'b1;
    @(posedge clk);
    #1 check_controls(0);
    rst_n = 1'b1;

    for (int cycle = 1; cycle <= INIT_CYCLES; cycle++) begin
      @(posedge clk);
      #1 check_controls(cycle);
      if (ready_cycle < 0 && ace_arready === '1 && ace_awready === '1 && apb_pready === 1'b1) begin
        ready_cycle = cycle;
      end
    end

    if (unknown != 0) begin
      $display("gl-reset: FAIL, %0d of %0d control output checks unknown", unknown, checks);
    end else if (ready_cycle < 0) begin
      $display(
          "gl-reset: FAIL, ace_arready, ace_awready and apb_pready not all high %0d cycles after reset",
          INIT_CYCLES);
    end else begin
      $display(
          "gl-reset: PASS, 18 control outputs known in all %0d cycles from the reset edge, ready after %0d cycles",
          INIT_CYCLES + 1, ready_cycle);
    end
    $finish;
  end

endmodule
