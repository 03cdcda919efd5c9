// Drives one bank's ports from the reference model every cycle
module fl2_tb_bank_env
  import fl2_pkg::*;
  import fl2_tb_bank_model_pkg::*;
(
    input logic clk,
    input logic rst_n,
    fl2_bank_req_if.xbar req,
    fl2_rsp_if.xbar rsp,
    fl2_snp_if.port snp,
    fl2_mem_if mem_monitor,
    fl2_cfg_if.regs cfg
);

  bank_model model;
  bank_sample_t sample;

  // The model decides at each edge from the values the bank saw at that edge
  always @(posedge clk) begin
    sample.init_done = cfg.init_done;
    sample.commit_done = cfg.commit_done;
    sample.req_ready = req.ready;
    sample.rsp_valid = rsp.valid;
    sample.rsp = rsp.rsp;
    sample.wake_valid = rsp.wake_valid;
    sample.wake = rsp.wake;
    sample.snp_valid = snp.req_valid;
    sample.snp_req = snp.req;
    sample.cr_ready = snp.cr_ready;
    sample.cd_ready = snp.cd_ready;
    sample.mem_ar_valid = mem_monitor.ar_valid;
    sample.mem_ar_ready = mem_monitor.ar_ready;
    sample.mem_ar_id = mem_monitor.ar_id;
    sample.mem_ar_line = mem_monitor.ar_line;
    sample.mem_r_valid = mem_monitor.r_valid;
    sample.mem_r_ready = mem_monitor.r_ready;
    sample.mem_r_id = mem_monitor.r_id;
    sample.mem_r_resp = mem_monitor.r_resp;
    sample.mem_r_last = mem_monitor.r_last;
    sample.mem_aw_valid = mem_monitor.aw_valid;
    sample.mem_aw_ready = mem_monitor.aw_ready;
    sample.mem_aw_id = mem_monitor.aw_id;
    sample.mem_aw_line = mem_monitor.aw_line;
    sample.mem_b_valid = mem_monitor.b_valid;
    sample.mem_b_id = mem_monitor.b_id;
    sample.fill_alloc = fl2_tb_bank.u_bank.mshr_cmd.cmd == fl2_bank_pkg::MCMD_ALLOC
        && fl2_tb_bank.u_bank.mshr_cmd.alloc.miss;
    sample.fill_alloc_mshr = fl2_tb_bank.u_bank.mshr_cmd.idx;
    sample.fill_alloc_port = fl2_tb_bank.u_bank.mshr_cmd.alloc.port;
    sample.fill_alloc_line = fl2_tb_bank.u_bank.mshr_cmd.alloc.line;
    model.step(sample, !rst_n);

    req.valid <= model.drive_req_valid;
    req.req <= model.drive_req;
    snp.req_ready <= model.drive_snp_ready;
    snp.cr_valid <= model.drive_cr_valid;
    snp.cr <= model.drive_cr;
    snp.cd_valid <= model.drive_cd_valid;
    snp.cd <= model.drive_cd;
    cfg.mask_next <= model.drive_mask;
    cfg.commit <= model.drive_commit;
  end

  // Retirement and walks, set by the tests that use them
  way_mask_t retired = '0;
  way_mask_t retiring = '0;
  logic walk_start = 1'b0;
  walk_cmd_t walk_cmd = '0;
  logic [7:0] walk_rate = 8'd8;

  assign cfg.retired = retired;
  assign cfg.retiring = retiring;
  assign cfg.walk_start = walk_start;
  assign cfg.walk_cmd = walk_cmd;
  assign cfg.walk_rate = walk_rate;

  // Scrubbing, set by the tests that use it, and lost-line clears stay idle
  logic scrub_enable = 1'b0;
  logic [23:0] scrub_interval = 24'h00_1000;

  assign cfg.scrub_enable = scrub_enable;
  assign cfg.scrub_interval = scrub_interval;
  assign cfg.lost_clear = 1'b0;
  assign cfg.lost_clear_entry = '0;
  assign cfg.lost_clear_all = 1'b0;

endmodule
