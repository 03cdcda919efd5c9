// Bank 0 with its arrays and flat ports for the layout flow
module fl2_pnr_bank
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requests from every port
    input  logic [NUM_CORES-1:0] req_valid,
    output logic [NUM_CORES-1:0] req_ready,
    input  req_t [NUM_CORES-1:0] req,

    // Responses and wake-ups
    output logic  rsp_valid,
    output rsp_t  rsp,
    output logic  rsp_wake_valid,
    output wake_t rsp_wake,

    // Snoops to every core
    output logic [NUM_CORES-1:0] snp_req_valid,
    input logic [NUM_CORES-1:0] snp_req_ready,
    output snp_req_t [NUM_CORES-1:0] snp_req,
    input logic [NUM_CORES-1:0] snp_cr_valid,
    output logic [NUM_CORES-1:0] snp_cr_ready,
    input snp_cr_t [NUM_CORES-1:0] snp_cr,
    input logic [NUM_CORES-1:0] snp_cd_valid,
    output logic [NUM_CORES-1:0] snp_cd_ready,
    input snp_cd_t [NUM_CORES-1:0] snp_cd,

    // Fills and write-backs
    output logic mem_ar_valid,
    input logic mem_ar_ready,
    output mshr_idx_t mem_ar_id,
    output line_addr_t mem_ar_line,
    input logic mem_r_valid,
    output logic mem_r_ready,
    input mshr_idx_t mem_r_id,
    input beat_data_t mem_r_data,
    input logic [1:0] mem_r_resp,
    input logic mem_r_last,
    output logic mem_aw_valid,
    input logic mem_aw_ready,
    output wb_idx_t mem_aw_id,
    output line_addr_t mem_aw_line,
    output logic mem_aw_work,
    output logic mem_w_valid,
    input logic mem_w_ready,
    output beat_data_t mem_w_data,
    output logic mem_w_last,
    input logic mem_b_valid,
    input wb_idx_t mem_b_id,
    input logic [1:0] mem_b_resp,

    // Configuration and status
    input way_mask_t [NUM_CORES-1:0] cfg_mask_next,
    input logic cfg_commit,
    output logic cfg_commit_done,
    output logic cfg_init_done,
    input way_mask_t cfg_retired,
    input way_mask_t cfg_retiring,
    input logic cfg_walk_start,
    input walk_cmd_t cfg_walk_cmd,
    input logic [7:0] cfg_walk_rate,
    output logic cfg_walk_busy,
    output logic cfg_walk_lost,
    input logic cfg_scrub_enable,
    input logic [23:0] cfg_scrub_interval,
    output logic cfg_err_valid,
    output err_report_t cfg_err_report,
    output lost_entry_t [LOST_ENTRIES-1:0] cfg_lost,
    input logic cfg_lost_clear,
    input lost_idx_t cfg_lost_clear_entry,
    input logic cfg_lost_clear_all,
    output logic cfg_lost_overflow
);

  fl2_bank_req_if bank_req ();
  fl2_rsp_if bank_rsp ();
  fl2_snp_if #(.PEERS(NUM_CORES)) bank_snp ();
  fl2_mem_if bank_mem ();
  fl2_cfg_if bank_cfg ();

  // Requests and responses
  assign bank_req.valid = req_valid;
  assign req_ready = bank_req.ready;
  assign bank_req.req = req;
  assign rsp_valid = bank_rsp.valid;
  assign rsp = bank_rsp.rsp;
  assign rsp_wake_valid = bank_rsp.wake_valid;
  assign rsp_wake = bank_rsp.wake;

  // Snoops
  assign snp_req_valid = bank_snp.req_valid;
  assign bank_snp.req_ready = snp_req_ready;
  assign snp_req = bank_snp.req;
  assign bank_snp.cr_valid = snp_cr_valid;
  assign snp_cr_ready = bank_snp.cr_ready;
  assign bank_snp.cr = snp_cr;
  assign bank_snp.cd_valid = snp_cd_valid;
  assign snp_cd_ready = bank_snp.cd_ready;
  assign bank_snp.cd = snp_cd;

  // Memory side
  assign mem_ar_valid = bank_mem.ar_valid;
  assign bank_mem.ar_ready = mem_ar_ready;
  assign mem_ar_id = bank_mem.ar_id;
  assign mem_ar_line = bank_mem.ar_line;
  assign bank_mem.r_valid = mem_r_valid;
  assign mem_r_ready = bank_mem.r_ready;
  assign bank_mem.r_id = mem_r_id;
  assign bank_mem.r_data = mem_r_data;
  assign bank_mem.r_resp = mem_r_resp;
  assign bank_mem.r_last = mem_r_last;
  assign mem_aw_valid = bank_mem.aw_valid;
  assign bank_mem.aw_ready = mem_aw_ready;
  assign mem_aw_id = bank_mem.aw_id;
  assign mem_aw_line = bank_mem.aw_line;
  assign mem_aw_work = bank_mem.aw_work;
  assign mem_w_valid = bank_mem.w_valid;
  assign bank_mem.w_ready = mem_w_ready;
  assign mem_w_data = bank_mem.w_data;
  assign mem_w_last = bank_mem.w_last;
  assign bank_mem.b_valid = mem_b_valid;
  assign bank_mem.b_id = mem_b_id;
  assign bank_mem.b_resp = mem_b_resp;

  // Configuration
  assign bank_cfg.mask_next = cfg_mask_next;
  assign bank_cfg.commit = cfg_commit;
  assign cfg_commit_done = bank_cfg.commit_done;
  assign cfg_init_done = bank_cfg.init_done;
  assign bank_cfg.retired = cfg_retired;
  assign bank_cfg.retiring = cfg_retiring;
  assign bank_cfg.walk_start = cfg_walk_start;
  assign bank_cfg.walk_cmd = cfg_walk_cmd;
  assign bank_cfg.walk_rate = cfg_walk_rate;
  assign cfg_walk_busy = bank_cfg.walk_busy;
  assign cfg_walk_lost = bank_cfg.walk_lost;
  assign bank_cfg.scrub_enable = cfg_scrub_enable;
  assign bank_cfg.scrub_interval = cfg_scrub_interval;
  assign cfg_err_valid = bank_cfg.err_valid;
  assign cfg_err_report = bank_cfg.err_report;
  assign cfg_lost = bank_cfg.lost;
  assign bank_cfg.lost_clear = cfg_lost_clear;
  assign bank_cfg.lost_clear_entry = cfg_lost_clear_entry;
  assign bank_cfg.lost_clear_all = cfg_lost_clear_all;
  assign cfg_lost_overflow = bank_cfg.lost_overflow;

  fl2_bank #(
      .BANK_ID(0)
  ) u_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (bank_req),
      .rsp  (bank_rsp),
      .snp  (bank_snp),
      .mem  (bank_mem),
      .cfg  (bank_cfg)
  );

endmodule
