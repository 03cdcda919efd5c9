// Proof harness: the formal build with two abstract L1s and an AXI4 memory
module fl2_fv_top
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
#(
    parameter int unsigned PROGRESS_LIMIT = 128,
    parameter int unsigned STALL_LIMIT = 4,
    parameter int unsigned WATCH_BYTE = 39,
    parameter bit FIXED_TAG = 1'b1,
    parameter logic [TAG_W-1:0] WATCH_TAG = TAG_W'(24'h96_5a3c),
    parameter int unsigned REACH = 0
) (
    input logic clk,

    // Watched line, and the watched byte memory holds at the start
    input line_addr_t watch_line_in,
    input logic [7:0] memory_value_in,

    // Free choices of the L1s
    input logic [NUM_CORES-1:0] choose_issue,
    input op_e [NUM_CORES-1:0] choose_op,
    input logic [NUM_CORES-1:0] choose_store,
    input logic [NUM_CORES-1:0] choose_drop,
    input logic [NUM_CORES-1:0] choose_keep,
    input logic [NUM_CORES-1:0] choose_pass,
    input logic [NUM_CORES-1:0] choose_data,
    input logic [NUM_CORES-1:0] choose_answer,
    input logic [NUM_CORES-1:0] choose_ack,
    input logic [NUM_CORES-1:0] choose_rready,
    input logic [NUM_CORES-1:0] choose_bready,
    input logic [NUM_CORES-1:0] choose_acready,
    input logic [NUM_CORES-1:0][BEAT_BYTES-1:0] choose_wstrb,

    // Free choices of the memory
    input logic choose_arready,
    input logic choose_start,
    input logic [MEM_ID_W-1:0] choose_rid,
    input logic choose_awready,
    input logic choose_wready,
    input logic choose_bvalid
);

  localparam logic [2:0] L1_I = 3'd0;
  localparam logic [2:0] L1_SC = 3'd1;
  localparam logic [2:0] L1_SD = 3'd2;
  localparam logic [2:0] L1_UC = 3'd3;
  localparam logic [2:0] L1_UD = 3'd4;

  // Reset for the first cycle, then the watched line is held. The watched byte is a
  // constant, so the other byte lanes stay zero and the solver folds them away.
  logic rst_n = 1'b0;
  line_addr_t watch_line_q;
  line_addr_t watch_line;
  logic [OFFSET_W-1:0] watch_offset;
  logic [ADDR_W-1:0] watch_addr;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    if (!rst_n) watch_line_q <= watch_line_in;
  end

  // The proofs fix the tag and leave the set free. The block only compares tags for
  // equality, so one tag stands for all of them, and a constant lets the solver drop the
  // address bits from every queue. The tag is not zero, so it never matches a reset entry.
  assign watch_line   = FIXED_TAG ? {WATCH_TAG, watch_line_q[LINE_ADDR_W-TAG_W-1:0]} : watch_line_q;
  assign watch_offset = OFFSET_W'(WATCH_BYTE);
  assign watch_addr   = {watch_line, watch_offset};

  // Top-level ports
  logic [NUM_CORES-1:0] ace_arvalid;
  logic [NUM_CORES-1:0] ace_arready;
  logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_arid;
  logic [NUM_CORES-1:0][ADDR_W-1:0] ace_araddr;
  logic [NUM_CORES-1:0][7:0] ace_arlen;
  logic [NUM_CORES-1:0][2:0] ace_arsize;
  logic [NUM_CORES-1:0][1:0] ace_arburst;
  logic [NUM_CORES-1:0][3:0] ace_arsnoop;
  logic [NUM_CORES-1:0][1:0] ace_ardomain;
  logic [NUM_CORES-1:0] ace_rvalid;
  logic [NUM_CORES-1:0] ace_rready;
  logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_rid;
  beat_data_t [NUM_CORES-1:0] ace_rdata;
  logic [NUM_CORES-1:0][3:0] ace_rresp;
  logic [NUM_CORES-1:0] ace_rlast;
  logic [NUM_CORES-1:0] ace_rack;
  logic [NUM_CORES-1:0] ace_awvalid;
  logic [NUM_CORES-1:0] ace_awready;
  logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_awid;
  logic [NUM_CORES-1:0][ADDR_W-1:0] ace_awaddr;
  logic [NUM_CORES-1:0][7:0] ace_awlen;
  logic [NUM_CORES-1:0][2:0] ace_awsize;
  logic [NUM_CORES-1:0][1:0] ace_awburst;
  logic [NUM_CORES-1:0][2:0] ace_awsnoop;
  logic [NUM_CORES-1:0][1:0] ace_awdomain;
  logic [NUM_CORES-1:0] ace_wvalid;
  logic [NUM_CORES-1:0] ace_wready;
  beat_data_t [NUM_CORES-1:0] ace_wdata;
  logic [NUM_CORES-1:0][BEAT_BYTES-1:0] ace_wstrb;
  logic [NUM_CORES-1:0] ace_wlast;
  logic [NUM_CORES-1:0] ace_bvalid;
  logic [NUM_CORES-1:0] ace_bready;
  logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_bid;
  logic [NUM_CORES-1:0][1:0] ace_bresp;
  logic [NUM_CORES-1:0] ace_wack;
  logic [NUM_CORES-1:0] ace_acvalid;
  logic [NUM_CORES-1:0] ace_acready;
  logic [NUM_CORES-1:0][ADDR_W-1:0] ace_acaddr;
  logic [NUM_CORES-1:0][3:0] ace_acsnoop;
  logic [NUM_CORES-1:0][2:0] ace_acprot;
  logic [NUM_CORES-1:0] ace_crvalid;
  logic [NUM_CORES-1:0] ace_crready;
  logic [NUM_CORES-1:0][4:0] ace_crresp;
  logic [NUM_CORES-1:0] ace_cdvalid;
  logic [NUM_CORES-1:0] ace_cdready;
  beat_data_t [NUM_CORES-1:0] ace_cddata;
  logic [NUM_CORES-1:0] ace_cdlast;

  logic mem_arvalid;
  logic mem_arready;
  logic [MEM_ID_W-1:0] mem_arid;
  logic [ADDR_W-1:0] mem_araddr;
  logic [7:0] mem_arlen;
  logic [2:0] mem_arsize;
  logic [1:0] mem_arburst;
  logic [3:0] mem_arcache;
  logic [2:0] mem_arprot;
  logic mem_rvalid;
  logic mem_rready;
  logic [MEM_ID_W-1:0] mem_rid;
  beat_data_t mem_rdata;
  logic [1:0] mem_rresp;
  logic mem_rlast;
  logic mem_awvalid;
  logic mem_awready;
  logic [MEM_ID_W-1:0] mem_awid;
  logic [ADDR_W-1:0] mem_awaddr;
  logic [7:0] mem_awlen;
  logic [2:0] mem_awsize;
  logic [1:0] mem_awburst;
  logic [3:0] mem_awcache;
  logic [2:0] mem_awprot;
  logic mem_wvalid;
  logic mem_wready;
  beat_data_t mem_wdata;
  logic [BEAT_BYTES-1:0] mem_wstrb;
  logic mem_wlast;
  logic mem_bvalid;
  logic mem_bready;
  logic [MEM_ID_W-1:0] mem_bid;
  logic [1:0] mem_bresp;

  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq_corrected;
  logic irq_uncorrectable;
  logic irq_fatal;
  logic irq_maint;

  fl2_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ace_arvalid(ace_arvalid),
      .ace_arready(ace_arready),
      .ace_arid(ace_arid),
      .ace_araddr(ace_araddr),
      .ace_arlen(ace_arlen),
      .ace_arsize(ace_arsize),
      .ace_arburst(ace_arburst),
      .ace_arlock('0),
      .ace_arcache('0),
      .ace_arprot('0),
      .ace_arsnoop(ace_arsnoop),
      .ace_ardomain(ace_ardomain),
      .ace_arbar('0),
      .ace_rvalid(ace_rvalid),
      .ace_rready(ace_rready),
      .ace_rid(ace_rid),
      .ace_rdata(ace_rdata),
      .ace_rresp(ace_rresp),
      .ace_rlast(ace_rlast),
      .ace_rack(ace_rack),
      .ace_awvalid(ace_awvalid),
      .ace_awready(ace_awready),
      .ace_awid(ace_awid),
      .ace_awaddr(ace_awaddr),
      .ace_awlen(ace_awlen),
      .ace_awsize(ace_awsize),
      .ace_awburst(ace_awburst),
      .ace_awlock('0),
      .ace_awcache('0),
      .ace_awprot('0),
      .ace_awsnoop(ace_awsnoop),
      .ace_awdomain(ace_awdomain),
      .ace_awbar('0),
      .ace_wvalid(ace_wvalid),
      .ace_wready(ace_wready),
      .ace_wdata(ace_wdata),
      .ace_wstrb(ace_wstrb),
      .ace_wlast(ace_wlast),
      .ace_bvalid(ace_bvalid),
      .ace_bready(ace_bready),
      .ace_bid(ace_bid),
      .ace_bresp(ace_bresp),
      .ace_wack(ace_wack),
      .ace_acvalid(ace_acvalid),
      .ace_acready(ace_acready),
      .ace_acaddr(ace_acaddr),
      .ace_acsnoop(ace_acsnoop),
      .ace_acprot(ace_acprot),
      .ace_crvalid(ace_crvalid),
      .ace_crready(ace_crready),
      .ace_crresp(ace_crresp),
      .ace_cdvalid(ace_cdvalid),
      .ace_cdready(ace_cdready),
      .ace_cddata(ace_cddata),
      .ace_cdlast(ace_cdlast),
      .mem_arvalid(mem_arvalid),
      .mem_arready(mem_arready),
      .mem_arid(mem_arid),
      .mem_araddr(mem_araddr),
      .mem_arlen(mem_arlen),
      .mem_arsize(mem_arsize),
      .mem_arburst(mem_arburst),
      .mem_arcache(mem_arcache),
      .mem_arprot(mem_arprot),
      .mem_rvalid(mem_rvalid),
      .mem_rready(mem_rready),
      .mem_rid(mem_rid),
      .mem_rdata(mem_rdata),
      .mem_rresp(mem_rresp),
      .mem_rlast(mem_rlast),
      .mem_awvalid(mem_awvalid),
      .mem_awready(mem_awready),
      .mem_awid(mem_awid),
      .mem_awaddr(mem_awaddr),
      .mem_awlen(mem_awlen),
      .mem_awsize(mem_awsize),
      .mem_awburst(mem_awburst),
      .mem_awcache(mem_awcache),
      .mem_awprot(mem_awprot),
      .mem_wvalid(mem_wvalid),
      .mem_wready(mem_wready),
      .mem_wdata(mem_wdata),
      .mem_wstrb(mem_wstrb),
      .mem_wlast(mem_wlast),
      .mem_bvalid(mem_bvalid),
      .mem_bready(mem_bready),
      .mem_bid(mem_bid),
      .mem_bresp(mem_bresp),
      .apb_psel(1'b0),
      .apb_penable(1'b0),
      .apb_pwrite(1'b0),
      .apb_paddr('0),
      .apb_pwdata('0),
      .apb_pstrb('0),
      .apb_pprot('0),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq_corrected(irq_corrected),
      .irq_uncorrectable(irq_uncorrectable),
      .irq_fatal(irq_fatal),
      .irq_maint(irq_maint)
  );

  // Value numbering: every new value of the watched byte is one more than the last
  // handed out, so a value names the write that made it.
  logic [7:0] base_value;
  logic [7:0] issued_q;
  logic [7:0] next_value;
  logic [7:0] golden_q;

  logic [NUM_CORES-1:0][2:0] l1_state;
  logic [NUM_CORES-1:0][7:0] l1_value;
  logic [NUM_CORES-1:0] l1_store;
  logic [NUM_CORES-1:0][7:0] l1_store_value;
  logic [NUM_CORES-1:0] l1_nosnoop_write;
  logic [NUM_CORES-1:0] l1_nosnoop_done;
  logic [NUM_CORES-1:0][7:0] l1_nosnoop_value;
  logic [NUM_CORES-1:0] l1_nosnoop_issue;
  logic [NUM_CORES-1:0] l1_read_beat;
  logic [NUM_CORES-1:0] l1_read_nosnoop;
  logic [NUM_CORES-1:0] l1_write_pending;
  logic [NUM_CORES-1:0] l1_busy;
  logic [NUM_CORES-1:0][7:0] l1_busy_cycles;

  assign next_value = base_value + issued_q + 8'd1;

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_l1
    fl2_fv_l1 #(
        .CORE(core),
        .STALL_LIMIT(STALL_LIMIT)
    ) u_l1 (
        .clk(clk),
        .rst_n(rst_n),
        .watch_line(watch_line),
        .watch_offset(watch_offset),
        .next_value(next_value),
        .choose_issue(choose_issue[core]),
        .choose_op(choose_op[core]),
        .choose_store(choose_store[core]),
        .choose_drop(choose_drop[core]),
        .choose_keep(choose_keep[core]),
        .choose_pass(choose_pass[core]),
        .choose_data(choose_data[core]),
        .choose_answer(choose_answer[core]),
        .choose_ack(choose_ack[core]),
        .choose_rready(choose_rready[core]),
        .choose_bready(choose_bready[core]),
        .choose_acready(choose_acready[core]),
        .choose_wstrb(choose_wstrb[core]),
        .choose_beat('0),
        .arvalid(ace_arvalid[core]),
        .arready(ace_arready[core]),
        .arid(ace_arid[core]),
        .araddr(ace_araddr[core]),
        .arlen(ace_arlen[core]),
        .arsize(ace_arsize[core]),
        .arburst(ace_arburst[core]),
        .arsnoop(ace_arsnoop[core]),
        .ardomain(ace_ardomain[core]),
        .rvalid(ace_rvalid[core]),
        .rready(ace_rready[core]),
        .rdata(ace_rdata[core]),
        .rresp(ace_rresp[core]),
        .rlast(ace_rlast[core]),
        .rack(ace_rack[core]),
        .awvalid(ace_awvalid[core]),
        .awready(ace_awready[core]),
        .awid(ace_awid[core]),
        .awaddr(ace_awaddr[core]),
        .awlen(ace_awlen[core]),
        .awsize(ace_awsize[core]),
        .awburst(ace_awburst[core]),
        .awsnoop(ace_awsnoop[core]),
        .awdomain(ace_awdomain[core]),
        .wvalid(ace_wvalid[core]),
        .wready(ace_wready[core]),
        .wdata(ace_wdata[core]),
        .wstrb(ace_wstrb[core]),
        .wlast(ace_wlast[core]),
        .bvalid(ace_bvalid[core]),
        .bready(ace_bready[core]),
        .bresp(ace_bresp[core]),
        .wack(ace_wack[core]),
        .acvalid(ace_acvalid[core]),
        .acready(ace_acready[core]),
        .acsnoop(ace_acsnoop[core]),
        .crvalid(ace_crvalid[core]),
        .crready(ace_crready[core]),
        .crresp(ace_crresp[core]),
        .cdvalid(ace_cdvalid[core]),
        .cdready(ace_cdready[core]),
        .cddata(ace_cddata[core]),
        .cdlast(ace_cdlast[core]),
        .state(l1_state[core]),
        .value(l1_value[core]),
        .store(l1_store[core]),
        .store_value(l1_store_value[core]),
        .nosnoop_issue(l1_nosnoop_issue[core]),
        .nosnoop_write(l1_nosnoop_write[core]),
        .nosnoop_done(l1_nosnoop_done[core]),
        .nosnoop_value(l1_nosnoop_value[core]),
        .read_beat(l1_read_beat[core]),
        .read_nosnoop(l1_read_nosnoop[core]),
        .write_pending(l1_write_pending[core]),
        .busy(l1_busy[core]),
        .busy_cycles(l1_busy_cycles[core])
    );
  end

  logic [7:0] memory_value;
  logic memory_write_watched;
  logic [7:0] memory_write_value;
  logic memory_write_in_flight;

  fl2_fv_mem #(
      .STALL_LIMIT(STALL_LIMIT)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .watch_line(watch_line),
      .watch_offset(watch_offset),
      .choose_arready(choose_arready),
      .choose_start(choose_start),
      .choose_rid(choose_rid),
      .choose_awready(choose_awready),
      .choose_wready(choose_wready),
      .choose_bvalid(choose_bvalid),
      .choose_beat('0),
      .arvalid(mem_arvalid),
      .arready(mem_arready),
      .arid(mem_arid),
      .araddr(mem_araddr),
      .rvalid(mem_rvalid),
      .rready(mem_rready),
      .rid(mem_rid),
      .rdata(mem_rdata),
      .rresp(mem_rresp),
      .rlast(mem_rlast),
      .awvalid(mem_awvalid),
      .awready(mem_awready),
      .awid(mem_awid),
      .awaddr(mem_awaddr),
      .wvalid(mem_wvalid),
      .wready(mem_wready),
      .wdata(mem_wdata),
      .wstrb(mem_wstrb),
      .wlast(mem_wlast),
      .bvalid(mem_bvalid),
      .bready(mem_bready),
      .bid(mem_bid),
      .bresp(mem_bresp),
      .initial_value(memory_value_in),
      .value(memory_value),
      .write_watched(memory_write_watched),
      .write_value(memory_write_value),
      .write_in_flight(memory_write_in_flight)
  );

  // Last written value of the watched byte
  logic nosnoop_pending;
  logic [7:0] nosnoop_value;

  assign nosnoop_pending = l1_nosnoop_write != '0;
  assign nosnoop_value   = l1_nosnoop_write[0] ? l1_nosnoop_value[0] : l1_nosnoop_value[1];

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!started_q) base_value <= memory_value_in;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
      golden_q <= started_q ? memory_value : memory_value_in;
    end else begin
      if (l1_store != '0 || l1_nosnoop_issue != '0) issued_q <= issued_q + 8'd1;
      if (l1_store[0]) golden_q <= l1_store_value[0];
      else if (l1_store[1]) golden_q <= l1_store_value[1];
      else if (l1_nosnoop_done[0]) golden_q <= l1_nosnoop_value[0];
      else if (l1_nosnoop_done[1]) golden_q <= l1_nosnoop_value[1];
    end
  end

  // One new value per cycle, and none while a WriteNoSnoop of the line is outstanding,
  // because its place among the other writes is chosen inside the bank
  always @(posedge clk) begin
    if (rst_n) begin
      assume ($countones({l1_store, l1_nosnoop_issue}) <= 1);
      assume (!(nosnoop_pending && (l1_store != '0 || l1_nosnoop_issue != '0)));
    end
  end

  // Tag entry of the watched line, read from the tag RAM flops
  tag_row_t watch_row;
  logic [TAG_ROW_W-1:0] watch_code_row;
  assign watch_code_row = u_dut.gen_bank[0].u_bank.u_array_ctrl.u_tag_ram.gen_flops.mem[addr_set(
      watch_addr
  )];

  for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_entry
    assign watch_row[way] = watch_code_row[way*TAG_CODE_W+:TAG_ENTRY_W];
  end

  logic [NUM_CORES-1:0] l2_holder;
  logic l2_dirty;

  always_comb begin
    l2_holder = '0;
    l2_dirty  = 1'b0;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      if (watch_row[way].valid && watch_row[way].tag == addr_tag(watch_addr)) begin
        l2_holder |= watch_row[way].holders;
        l2_dirty |= watch_row[way].dirty;
      end
    end
  end

  // The watched line in an MSHR or a write-back entry
  logic line_in_flight;

  always_comb begin
    line_in_flight = 1'b0;
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      if (u_dut.gen_bank[0].u_bank.u_mshr.u_entries.state[m] != M_FREE &&
          (u_dut.gen_bank[0].u_bank.u_mshr.u_entries.line[m] == watch_line ||
           (u_dut.gen_bank[0].u_bank.u_mshr.u_entries.victim[m] &&
            u_dut.gen_bank[0].u_bank.u_mshr.u_entries.victim_tag[m] == addr_tag(
              watch_addr
          ) && u_dut.gen_bank[0].u_bank.u_mshr.u_entries.line[m][SET_W-1:0] == addr_set(
              watch_addr
          )))) begin
        line_in_flight = 1'b1;
      end
    end
    for (int unsigned e = 0; e < WB_ENTRIES; e++) begin
      if (u_dut.gen_bank[0].u_bank.u_victim.valid[e] &&
          u_dut.gen_bank[0].u_bank.u_victim.line[e] == watch_line) begin
        line_in_flight = 1'b1;
      end
    end
  end

  // Properties
  logic any_dirty;
  logic any_write;

  always_comb begin
    any_dirty = 1'b0;
    any_write = 1'b0;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      any_dirty |= l1_state[core] inside {L1_UD, L1_SD};
      any_write |= l1_write_pending[core];
    end
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_check
    logic [7:0] read_value;
    logic other_holds;

    assign read_value = ace_rdata[core][watch_offset[3:0]*8+:8];

    // A ReadNoSnoop holds nothing, so a write may pass it once the bank has read the
    // line, and it may return any value that was the last one after its AR
    logic [7:0] floor_q;
    logic read_current;

    always_ff @(posedge clk) begin
      if (ace_arvalid[core] && ace_arready[core]) floor_q <= golden_q;
    end

    assign read_current = l1_read_nosnoop[core] ?
        read_value - floor_q <= golden_q - floor_q : read_value == golden_q;
    assign other_holds = l1_state[NUM_CORES-1-core] != L1_I;

    always @(posedge clk) begin
      if (rst_n) begin
        // Single writer
        if (l1_state[core] inside {L1_UC, L1_UD}) single_writer : assert (!other_holds);

        // Inclusion
        if (l1_state[core] != L1_I) inclusion : assert (l2_holder[core]);

        // Data held and data read
        if (l1_state[core] != L1_I) begin
          data_held :
          assert (l1_value[core] == golden_q ||
                              (nosnoop_pending && l1_value[core] == nosnoop_value));
        end
        if (l1_read_beat[core]) begin
          data_read : assert (read_current || (nosnoop_pending && read_value == nosnoop_value));
        end

        // Progress
        progress : assert (l1_busy_cycles[core] < 8'(PROGRESS_LIMIT));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Memory writes only newer values, once each
      if (memory_write_watched) begin
        memory_newer :
        assert (memory_write_value - memory_value != 8'd0 &&
                               memory_write_value - memory_value <=
                               base_value + issued_q - memory_value);
      end

      // Memory is current once no cache holds the line dirty
      if (!any_dirty && !any_write && !l2_dirty && !line_in_flight && !memory_write_in_flight) begin
        memory_current : assert (memory_value == golden_q);
      end
    end
  end

  // Reach witnesses. Each is an assertion that the event never happens, run in a task
  // that expects it to fail, so the counterexample shows the event within the depth.
  logic written_by_first_q;

  always_ff @(posedge clk) begin
    if (!rst_n) written_by_first_q <= 1'b0;
    else if (l1_store[0] || l1_nosnoop_done[0]) written_by_first_q <= 1'b1;
    else if (l1_store[1] || l1_nosnoop_done[1]) written_by_first_q <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (REACH == 1) reach_read : assert (!l1_read_beat[0]);
      if (REACH == 2) reach_handover : assert (!(l1_read_beat[1] && written_by_first_q));
    end
  end

  // Events the proofs must be able to reach
  always @(posedge clk) begin
    if (rst_n) begin
      cover_read : cover (l1_read_beat[0]);
      cover_shared : cover (l1_state[0] == L1_SC && l1_state[1] == L1_SC);
      cover_unique : cover (l1_state[1] == L1_UD);
      cover_handover :
      cover (l1_state[0] == L1_UD && golden_q != base_value && l1_value[1] != golden_q);
      cover_memory_write : cover (memory_write_watched);
    end
  end

endmodule
