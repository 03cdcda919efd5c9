// Cover points on commits, retirements and maintenance, bound into fl2_reconfig
module fl2_reconfig_cov
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic [1:0] commit_step,
    input logic [1:0] walk_step,
    input logic walk_retire,
    input logic commit_accept,
    input logic commit_reject,
    input logic commit_finish,
    input logic retire_write,
    input logic retire_accept,
    input logic recommission_accept,
    input logic recommission_reject,
    input logic retire_finish,
    input logic maint_write,
    input logic maint_accept,
    input logic maint_reject,
    input logic maint_finish,
    input logic [1:0] maint_op,
    input logic maint_range,
    input logic maint_all,
    input logic range_large,
    input logic walk_lost
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Command steps as numbered in fl2_reconfig
  localparam logic [1:0] STEP_IDLE = 2'd0;
  localparam logic [1:0] STEP_WAIT_INIT = 2'd1;

  // Commit
  cover_commit_accepted :
  cover property (commit_accept);
  cover_commit_finished :
  cover property (commit_finish);
  cover_commit_rejected :
  cover property (commit_reject);
  cover_commit_before_init :
  cover property (commit_step == STEP_WAIT_INIT && !init_done);

  // Retirement and recommissioning
  cover_retire_accepted :
  cover property (retire_accept);
  cover_retire_finished :
  cover property (retire_finish && !recommission_accept);
  cover_retire_rejected :
  cover property (retire_write && !retire_accept);
  cover_recommission_accepted :
  cover property (recommission_accept);
  cover_recommission_rejected :
  cover property (recommission_reject);
  cover_retire_lost_line :
  cover property (walk_lost && walk_retire);
  cover_commit_during_retire :
  cover property (commit_step != STEP_IDLE && walk_step != STEP_IDLE && walk_retire);

  // Maintenance by operation and scope
  logic maint_entry;

  assign maint_entry = maint_accept && !maint_range && !maint_all;

  cover_maint_clean :
  cover property (maint_accept && maint_op == 2'd1);
  cover_maint_invalidate :
  cover property (maint_accept && maint_op == 2'd2);
  cover_maint_clean_invalidate :
  cover property (maint_accept && maint_op == 2'd3);
  cover_maint_entry :
  cover property (maint_entry);
  cover_maint_all :
  cover property (maint_accept && !maint_range && maint_all);
  cover_maint_range :
  cover property (maint_accept && maint_range && !range_large);
  cover_maint_range_large :
  cover property (maint_accept && maint_range && range_large);
  cover_maint_finished :
  cover property (maint_finish);
  cover_maint_rejected :
  cover property (maint_write && maint_reject);
  cover_maint_lost_line :
  cover property (walk_lost && !walk_retire);
  cover_walk_before_init :
  cover property (walk_step == STEP_WAIT_INIT && !init_done);

endmodule

bind fl2_reconfig fl2_reconfig_cov u_reconfig_cov (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .commit_step(commit_step),
    .walk_step(walk_step),
    .walk_retire(walk_retire),
    .commit_accept(commit_accept),
    .commit_reject(commit_reject),
    .commit_finish(commit_finish),
    .retire_write(retire_write),
    .retire_accept(retire_accept),
    .recommission_accept(recommission_accept),
    .recommission_reject(recommission_reject),
    .retire_finish(retire_finish),
    .maint_write(maint_write),
    .maint_accept(maint_accept),
    .maint_reject(maint_reject),
    .maint_finish(maint_finish),
    .maint_op(maint_op),
    .maint_range(maint_range),
    .maint_all(maint_all),
    .range_large(range_large),
    .walk_lost(walk_lost)
);
