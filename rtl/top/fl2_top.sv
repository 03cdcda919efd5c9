// Faridabad-L2 top level
//
// One ingress and one snoop port per core, one bank per line-address interleave, one
// AXI4 master and the register block. This level only wires the units together: the
// crossbars below steer requests by their bank field and responses by their port field.
module fl2_top
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ACE ports, one per core
    input logic [NUM_CORES-1:0] ace_arvalid,
    output logic [NUM_CORES-1:0] ace_arready,
    input logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_arid,
    input logic [NUM_CORES-1:0][ADDR_W-1:0] ace_araddr,
    input logic [NUM_CORES-1:0][8-1:0] ace_arlen,
    input logic [NUM_CORES-1:0][3-1:0] ace_arsize,
    input logic [NUM_CORES-1:0][2-1:0] ace_arburst,
    input logic [NUM_CORES-1:0] ace_arlock,
    input logic [NUM_CORES-1:0][4-1:0] ace_arcache,
    input logic [NUM_CORES-1:0][3-1:0] ace_arprot,
    input logic [NUM_CORES-1:0][4-1:0] ace_arsnoop,
    input logic [NUM_CORES-1:0][2-1:0] ace_ardomain,
    input logic [NUM_CORES-1:0][2-1:0] ace_arbar,
    output logic [NUM_CORES-1:0] ace_rvalid,
    input logic [NUM_CORES-1:0] ace_rready,
    output logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_rid,
    output logic [NUM_CORES-1:0][BEAT_W-1:0] ace_rdata,
    output logic [NUM_CORES-1:0][4-1:0] ace_rresp,
    output logic [NUM_CORES-1:0] ace_rlast,
    input logic [NUM_CORES-1:0] ace_rack,
    input logic [NUM_CORES-1:0] ace_awvalid,
    output logic [NUM_CORES-1:0] ace_awready,
    input logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_awid,
    input logic [NUM_CORES-1:0][ADDR_W-1:0] ace_awaddr,
    input logic [NUM_CORES-1:0][8-1:0] ace_awlen,
    input logic [NUM_CORES-1:0][3-1:0] ace_awsize,
    input logic [NUM_CORES-1:0][2-1:0] ace_awburst,
    input logic [NUM_CORES-1:0] ace_awlock,
    input logic [NUM_CORES-1:0][4-1:0] ace_awcache,
    input logic [NUM_CORES-1:0][3-1:0] ace_awprot,
    input logic [NUM_CORES-1:0][3-1:0] ace_awsnoop,
    input logic [NUM_CORES-1:0][2-1:0] ace_awdomain,
    input logic [NUM_CORES-1:0][2-1:0] ace_awbar,
    input logic [NUM_CORES-1:0] ace_wvalid,
    output logic [NUM_CORES-1:0] ace_wready,
    input logic [NUM_CORES-1:0][BEAT_W-1:0] ace_wdata,
    input logic [NUM_CORES-1:0][BEAT_BYTES-1:0] ace_wstrb,
    input logic [NUM_CORES-1:0] ace_wlast,
    output logic [NUM_CORES-1:0] ace_bvalid,
    input logic [NUM_CORES-1:0] ace_bready,
    output logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_bid,
    output logic [NUM_CORES-1:0][2-1:0] ace_bresp,
    input logic [NUM_CORES-1:0] ace_wack,
    output logic [NUM_CORES-1:0] ace_acvalid,
    input logic [NUM_CORES-1:0] ace_acready,
    output logic [NUM_CORES-1:0][ADDR_W-1:0] ace_acaddr,
    output logic [NUM_CORES-1:0][4-1:0] ace_acsnoop,
    output logic [NUM_CORES-1:0][3-1:0] ace_acprot,
    input logic [NUM_CORES-1:0] ace_crvalid,
    output logic [NUM_CORES-1:0] ace_crready,
    input logic [NUM_CORES-1:0][5-1:0] ace_crresp,
    input logic [NUM_CORES-1:0] ace_cdvalid,
    output logic [NUM_CORES-1:0] ace_cdready,
    input logic [NUM_CORES-1:0][BEAT_W-1:0] ace_cddata,
    input logic [NUM_CORES-1:0] ace_cdlast,

    // AXI4 master
    output logic mem_arvalid,
    input logic mem_arready,
    output logic [MEM_ID_W-1:0] mem_arid,
    output logic [ADDR_W-1:0] mem_araddr,
    output logic [8-1:0] mem_arlen,
    output logic [3-1:0] mem_arsize,
    output logic [2-1:0] mem_arburst,
    output logic [4-1:0] mem_arcache,
    output logic [3-1:0] mem_arprot,
    input logic mem_rvalid,
    output logic mem_rready,
    input logic [MEM_ID_W-1:0] mem_rid,
    input logic [BEAT_W-1:0] mem_rdata,
    input logic [2-1:0] mem_rresp,
    input logic mem_rlast,
    output logic mem_awvalid,
    input logic mem_awready,
    output logic [MEM_ID_W-1:0] mem_awid,
    output logic [ADDR_W-1:0] mem_awaddr,
    output logic [8-1:0] mem_awlen,
    output logic [3-1:0] mem_awsize,
    output logic [2-1:0] mem_awburst,
    output logic [4-1:0] mem_awcache,
    output logic [3-1:0] mem_awprot,
    output logic mem_wvalid,
    input logic mem_wready,
    output logic [BEAT_W-1:0] mem_wdata,
    output logic [BEAT_BYTES-1:0] mem_wstrb,
    output logic mem_wlast,
    input logic mem_bvalid,
    output logic mem_bready,
    input logic [MEM_ID_W-1:0] mem_bid,
    input logic [2-1:0] mem_bresp,

    // APB4 slave
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W/8-1:0] apb_pstrb,
    input logic [3-1:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    // Interrupts
    output logic irq_corrected,
    output logic irq_uncorrectable,
    output logic irq_fatal,
    output logic irq_maint
);

  // Unit interfaces
  fl2_ace_if ace[NUM_CORES] ();
  fl2_req_if port_req[NUM_CORES] ();
  fl2_port_rsp_if port_rsp[NUM_CORES] ();
  fl2_snp_if #(.PEERS(NUM_BANKS)) port_snp[NUM_CORES] ();
  fl2_hold_if hold[NUM_CORES] ();

  fl2_bank_req_if bank_req[NUM_BANKS] ();
  fl2_rsp_if bank_rsp[NUM_BANKS] ();
  fl2_snp_if #(.PEERS(NUM_CORES)) bank_snp[NUM_BANKS] ();
  fl2_mem_if bank_mem[NUM_BANKS] ();
  fl2_cfg_if bank_cfg[NUM_BANKS] ();

  fl2_mem_bus_if mem_bus ();
  fl2_cfg_bus_if cfg_bus ();
  fl2_axi_if axi ();
  fl2_apb_if apb ();

  logic init_done;
  logic [NUM_CORES-1:0][NUM_BANKS-1:0] req_ready_by_bank;
  logic [NUM_CORES-1:0] unsupported_read;
  logic [NUM_CORES-1:0] unsupported_write;

  assign init_done = &cfg_bus.init_done;

  // Flat ports to per-core views
  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_ace_ports
    assign ace[core].arvalid = ace_arvalid[core];
    assign ace_arready[core] = ace[core].arready;
    assign ace[core].arid = ace_arid[core];
    assign ace[core].araddr = ace_araddr[core];
    assign ace[core].arlen = ace_arlen[core];
    assign ace[core].arsize = ace_arsize[core];
    assign ace[core].arburst = ace_arburst[core];
    assign ace[core].arlock = ace_arlock[core];
    assign ace[core].arcache = ace_arcache[core];
    assign ace[core].arprot = ace_arprot[core];
    assign ace[core].arsnoop = ace_arsnoop[core];
    assign ace[core].ardomain = ace_ardomain[core];
    assign ace[core].arbar = ace_arbar[core];
    assign ace_rvalid[core] = ace[core].rvalid;
    assign ace[core].rready = ace_rready[core];
    assign ace_rid[core] = ace[core].rid;
    assign ace_rdata[core] = ace[core].rdata;
    assign ace_rresp[core] = ace[core].rresp;
    assign ace_rlast[core] = ace[core].rlast;
    assign ace[core].rack = ace_rack[core];
    assign ace[core].awvalid = ace_awvalid[core];
    assign ace_awready[core] = ace[core].awready;
    assign ace[core].awid = ace_awid[core];
    assign ace[core].awaddr = ace_awaddr[core];
    assign ace[core].awlen = ace_awlen[core];
    assign ace[core].awsize = ace_awsize[core];
    assign ace[core].awburst = ace_awburst[core];
    assign ace[core].awlock = ace_awlock[core];
    assign ace[core].awcache = ace_awcache[core];
    assign ace[core].awprot = ace_awprot[core];
    assign ace[core].awsnoop = ace_awsnoop[core];
    assign ace[core].awdomain = ace_awdomain[core];
    assign ace[core].awbar = ace_awbar[core];
    assign ace[core].wvalid = ace_wvalid[core];
    assign ace_wready[core] = ace[core].wready;
    assign ace[core].wdata = ace_wdata[core];
    assign ace[core].wstrb = ace_wstrb[core];
    assign ace[core].wlast = ace_wlast[core];
    assign ace_bvalid[core] = ace[core].bvalid;
    assign ace[core].bready = ace_bready[core];
    assign ace_bid[core] = ace[core].bid;
    assign ace_bresp[core] = ace[core].bresp;
    assign ace[core].wack = ace_wack[core];
    assign ace_acvalid[core] = ace[core].acvalid;
    assign ace[core].acready = ace_acready[core];
    assign ace_acaddr[core] = ace[core].acaddr;
    assign ace_acsnoop[core] = ace[core].acsnoop;
    assign ace_acprot[core] = ace[core].acprot;
    assign ace[core].crvalid = ace_crvalid[core];
    assign ace_crready[core] = ace[core].crready;
    assign ace[core].crresp = ace_crresp[core];
    assign ace[core].cdvalid = ace_cdvalid[core];
    assign ace_cdready[core] = ace[core].cdready;
    assign ace[core].cddata = ace_cddata[core];
    assign ace[core].cdlast = ace_cdlast[core];
  end

  // Flat ports to the AXI4 master and the register port
  assign mem_arvalid = axi.arvalid;
  assign axi.arready = mem_arready;
  assign mem_arid = axi.arid;
  assign mem_araddr = axi.araddr;
  assign mem_arlen = axi.arlen;
  assign mem_arsize = axi.arsize;
  assign mem_arburst = axi.arburst;
  assign mem_arcache = axi.arcache;
  assign mem_arprot = axi.arprot;
  assign axi.rvalid = mem_rvalid;
  assign mem_rready = axi.rready;
  assign axi.rid = mem_rid;
  assign axi.rdata = mem_rdata;
  assign axi.rresp = mem_rresp;
  assign axi.rlast = mem_rlast;
  assign mem_awvalid = axi.awvalid;
  assign axi.awready = mem_awready;
  assign mem_awid = axi.awid;
  assign mem_awaddr = axi.awaddr;
  assign mem_awlen = axi.awlen;
  assign mem_awsize = axi.awsize;
  assign mem_awburst = axi.awburst;
  assign mem_awcache = axi.awcache;
  assign mem_awprot = axi.awprot;
  assign mem_wvalid = axi.wvalid;
  assign axi.wready = mem_wready;
  assign mem_wdata = axi.wdata;
  assign mem_wstrb = axi.wstrb;
  assign mem_wlast = axi.wlast;
  assign axi.bvalid = mem_bvalid;
  assign mem_bready = axi.bready;
  assign axi.bid = mem_bid;
  assign axi.bresp = mem_bresp;
  assign apb.psel = apb_psel;
  assign apb.penable = apb_penable;
  assign apb.pwrite = apb_pwrite;
  assign apb.paddr = apb_paddr;
  assign apb.pwdata = apb_pwdata;
  assign apb.pstrb = apb_pstrb;
  assign apb.pprot = apb_pprot;
  assign apb_prdata = apb.prdata;
  assign apb_pready = apb.pready;
  assign apb_pslverr = apb.pslverr;
  // Ports and snoop ports
  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_core
    fl2_ingress #(
        .PORT_ID(core)
    ) u_ingress (
        .clk(clk),
        .rst_n(rst_n),
        .init_done(init_done),
        .ace(ace[core]),
        .req(port_req[core]),
        .rsp(port_rsp[core]),
        .hold(hold[core]),
        .unsupported_read(unsupported_read[core]),
        .unsupported_write(unsupported_write[core])
    );

    fl2_snoop_port #(
        .PORT_ID(core)
    ) u_snoop_port (
        .clk  (clk),
        .rst_n(rst_n),
        .ace  (ace[core]),
        .snp  (port_snp[core]),
        .hold (hold[core])
    );

    assign port_req[core].ready = req_ready_by_bank[core][port_req[core].req.bank];
  end

  // Banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    fl2_bank #(
        .BANK_ID(bank)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .req  (bank_req[bank]),
        .rsp  (bank_rsp[bank]),
        .snp  (bank_snp[bank]),
        .mem  (bank_mem[bank]),
        .cfg  (bank_cfg[bank])
    );

    // Configuration
    assign bank_cfg[bank].mask_next = cfg_bus.mask_next;
    assign bank_cfg[bank].commit = cfg_bus.commit;
    assign cfg_bus.commit_done[bank] = bank_cfg[bank].commit_done;
    assign cfg_bus.init_done[bank] = bank_cfg[bank].init_done;
    assign bank_cfg[bank].retired = cfg_bus.retired;
    assign bank_cfg[bank].retiring = cfg_bus.retiring;
    assign bank_cfg[bank].walk_start = cfg_bus.walk_start[bank];
    assign bank_cfg[bank].walk_cmd = cfg_bus.walk_cmd;
    assign bank_cfg[bank].walk_rate = cfg_bus.walk_rate;
    assign cfg_bus.walk_busy[bank] = bank_cfg[bank].walk_busy;
    assign cfg_bus.walk_lost[bank] = bank_cfg[bank].walk_lost;
    assign bank_cfg[bank].scrub_enable = cfg_bus.scrub_enable;
    assign bank_cfg[bank].scrub_interval = cfg_bus.scrub_interval;
    assign cfg_bus.err_valid[bank] = bank_cfg[bank].err_valid;
    assign cfg_bus.err_report[bank] = bank_cfg[bank].err_report;
    assign cfg_bus.lost[bank] = bank_cfg[bank].lost;
    assign bank_cfg[bank].lost_clear = cfg_bus.lost_clear[bank];
    assign bank_cfg[bank].lost_clear_entry = cfg_bus.lost_clear_entry;
    assign bank_cfg[bank].lost_clear_all = cfg_bus.lost_clear_all;
    assign cfg_bus.lost_overflow[bank] = bank_cfg[bank].lost_overflow;

    // Memory side
    assign mem_bus.ar_valid[bank] = bank_mem[bank].ar_valid;
    assign mem_bus.ar_id[bank] = bank_mem[bank].ar_id;
    assign mem_bus.ar_line[bank] = bank_mem[bank].ar_line;
    assign bank_mem[bank].ar_ready = mem_bus.ar_ready[bank];
    assign bank_mem[bank].r_valid = mem_bus.r_valid[bank];
    assign bank_mem[bank].r_id = mem_bus.r_id;
    assign bank_mem[bank].r_data = mem_bus.r_data;
    assign bank_mem[bank].r_resp = mem_bus.r_resp;
    assign bank_mem[bank].r_last = mem_bus.r_last;
    assign mem_bus.r_ready[bank] = bank_mem[bank].r_ready;
    assign mem_bus.aw_valid[bank] = bank_mem[bank].aw_valid;
    assign mem_bus.aw_id[bank] = bank_mem[bank].aw_id;
    assign mem_bus.aw_line[bank] = bank_mem[bank].aw_line;
    assign mem_bus.aw_work[bank] = bank_mem[bank].aw_work;
    assign bank_mem[bank].aw_ready = mem_bus.aw_ready[bank];
    assign mem_bus.w_valid[bank] = bank_mem[bank].w_valid;
    assign mem_bus.w_data[bank] = bank_mem[bank].w_data;
    assign mem_bus.w_strb[bank] = bank_mem[bank].w_strb;
    assign mem_bus.w_last[bank] = bank_mem[bank].w_last;
    assign bank_mem[bank].w_ready = mem_bus.w_ready[bank];
    assign bank_mem[bank].b_valid = mem_bus.b_valid[bank];
    assign bank_mem[bank].b_id = mem_bus.b_id;
    assign bank_mem[bank].b_resp = mem_bus.b_resp;
  end

  // Request, response and snoop crossbars
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_xbar_bank
    for (genvar core = 0; core < NUM_CORES; core++) begin : gen_xbar_core
      assign bank_req[bank].valid[core] = port_req[core].valid
          && (port_req[core].req.bank == bank_idx_t'(bank));
      assign bank_req[bank].req[core] = port_req[core].req;
      assign req_ready_by_bank[core][bank] = bank_req[bank].ready[core];

      assign port_rsp[core].valid[bank] = bank_rsp[bank].valid
          && (bank_rsp[bank].rsp.port == core_idx_t'(core));
      assign port_rsp[core].rsp[bank] = bank_rsp[bank].rsp;
      assign port_rsp[core].wake_valid[bank] = bank_rsp[bank].wake_valid
          && bank_rsp[bank].wake.ports[core];
      assign port_rsp[core].wake[bank] = bank_rsp[bank].wake;

      assign port_snp[core].req_valid[bank] = bank_snp[bank].req_valid[core];
      assign port_snp[core].req[bank] = bank_snp[bank].req[core];
      assign bank_snp[bank].req_ready[core] = port_snp[core].req_ready[bank];
      assign bank_snp[bank].cr_valid[core] = port_snp[core].cr_valid[bank];
      assign bank_snp[bank].cr[core] = port_snp[core].cr[bank];
      assign port_snp[core].cr_ready[bank] = bank_snp[bank].cr_ready[core];
      assign bank_snp[bank].cd_valid[core] = port_snp[core].cd_valid[bank];
      assign bank_snp[bank].cd[core] = port_snp[core].cd[bank];
      assign port_snp[core].cd_ready[bank] = bank_snp[bank].cd_ready[core];
    end
  end

  // Memory master
  fl2_axi_master u_axi_master (
      .clk  (clk),
      .rst_n(rst_n),
      .banks(mem_bus),
      .axi  (axi)
  );

  // Registers and interrupts
  fl2_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .cfg_reconfig(cfg_bus),
      .cfg_errors(cfg_bus),
      .unsupported_read(unsupported_read),
      .unsupported_write(unsupported_write),
      .irq_corrected(irq_corrected),
      .irq_uncorrectable(irq_uncorrectable),
      .irq_fatal(irq_fatal),
      .irq_maint(irq_maint)
  );

endmodule
