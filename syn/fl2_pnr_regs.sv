// Register block with flat ports for the layout flow
module fl2_pnr_regs
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    // Bank configuration and status
    output way_mask_t [NUM_CORES-1:0] cfg_mask_next,
    output logic cfg_commit,
    input logic [NUM_BANKS-1:0] cfg_commit_done,
    input logic [NUM_BANKS-1:0] cfg_init_done,
    output way_mask_t cfg_retired,
    output way_mask_t cfg_retiring,
    output logic [NUM_BANKS-1:0] cfg_walk_start,
    output walk_cmd_t cfg_walk_cmd,
    output logic [7:0] cfg_walk_rate,
    input logic [NUM_BANKS-1:0] cfg_walk_busy,
    input logic [NUM_BANKS-1:0] cfg_walk_lost,
    output logic cfg_scrub_enable,
    output logic [23:0] cfg_scrub_interval,
    input logic [NUM_BANKS-1:0] cfg_err_valid,
    input err_report_t [NUM_BANKS-1:0] cfg_err_report,
    input lost_entry_t [NUM_BANKS-1:0][LOST_ENTRIES-1:0] cfg_lost,
    output logic [NUM_BANKS-1:0] cfg_lost_clear,
    output lost_idx_t cfg_lost_clear_entry,
    output logic cfg_lost_clear_all,
    input logic [NUM_BANKS-1:0] cfg_lost_overflow,

    // Ingress events and interrupts
    input logic [NUM_CORES-1:0] unsupported_read,
    input logic [NUM_CORES-1:0] unsupported_write,
    output logic irq_corrected,
    output logic irq_uncorrectable,
    output logic irq_fatal,
    output logic irq_maint
);

  fl2_apb_if apb ();
  fl2_cfg_bus_if cfg_bus ();

  // APB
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

  // Configuration bus
  assign cfg_mask_next = cfg_bus.mask_next;
  assign cfg_commit = cfg_bus.commit;
  assign cfg_bus.commit_done = cfg_commit_done;
  assign cfg_bus.init_done = cfg_init_done;
  assign cfg_retired = cfg_bus.retired;
  assign cfg_retiring = cfg_bus.retiring;
  assign cfg_walk_start = cfg_bus.walk_start;
  assign cfg_walk_cmd = cfg_bus.walk_cmd;
  assign cfg_walk_rate = cfg_bus.walk_rate;
  assign cfg_bus.walk_busy = cfg_walk_busy;
  assign cfg_bus.walk_lost = cfg_walk_lost;
  assign cfg_scrub_enable = cfg_bus.scrub_enable;
  assign cfg_scrub_interval = cfg_bus.scrub_interval;
  assign cfg_bus.err_valid = cfg_err_valid;
  assign cfg_bus.err_report = cfg_err_report;
  assign cfg_bus.lost = cfg_lost;
  assign cfg_lost_clear = cfg_bus.lost_clear;
  assign cfg_lost_clear_entry = cfg_bus.lost_clear_entry;
  assign cfg_lost_clear_all = cfg_bus.lost_clear_all;
  assign cfg_bus.lost_overflow = cfg_lost_overflow;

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
