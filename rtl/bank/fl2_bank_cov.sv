// Cover points on the resources, errors and commands of one bank, bound into fl2_bank
module fl2_bank_cov
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Wake-ups and resources
    input logic mshr_wake_valid,
    input logic self_wake_valid,
    input logic rsp_valid,
    input rsp_kind_e rsp_kind,
    input logic [MSHR_COUNT_W-1:0] mshr_free,
    input logic [WB_COUNT_W-1:0] wb_free,

    // Errors and the lost-line list
    input logic data_double,
    input logic err_valid,
    input err_report_t err_report,
    input logic lost_insert,
    input logic lost_overflow,
    input logic lost_clear,

    // Write-back beats
    input logic w_valid,
    input logic w_ready,
    input logic [BEAT_BYTES-1:0] w_strb,

    // Scrubber and corrections
    input logic p1_valid,
    input pipe_op_t p1_op,
    input logic correct_pass,

    // Commit
    input logic apply_masks,
    input logic [NUM_MSHRS-1:0] fill_pending,
    input logic commit_done,

    // Way walker
    input logic walk_start,
    input walk_cmd_t walk_cmd,
    input logic walk_busy,
    input logic walk_room,
    input logic walk_lost
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reset at the previous edge. The $rose covers skip the first cycle after a reset,
  // because the sample they compare with predates it.
  logic was_reset;

  always_ff @(posedge clk) was_reset <= !rst_n;

  // Wake-ups and resources
  cover_wake_up :
  cover property (mshr_wake_valid);
  cover_wake_tag_repeat :
  cover property (self_wake_valid);
  cover_mshrs_full :
  cover property (mshr_free == '0);
  cover_write_back_full :
  cover property (wb_free == '0);

  // A read behind an older read of its ARID that found its clean line failed, sent back
  // while the line is refetched
  cover_behind_refetch :
  cover property (rsp_valid && rsp_kind == RSP_BEHIND && data_double);

  // Error reports by class
  logic report_tag;
  logic report_data;

  assign report_tag  = err_valid && err_report.array == ERR_ARRAY_TAG;
  assign report_data = err_valid && err_report.array == ERR_ARRAY_DATA;

  cover_tag_single :
  cover property (report_tag && err_report.err_class == ERR_CORRECTED);
  cover_tag_double :
  cover property (report_tag && err_report.err_class == ERR_TAG_DOUBLE);
  cover_data_single :
  cover property (report_data && err_report.err_class == ERR_CORRECTED);
  cover_data_double_clean :
  cover property (report_data && err_report.err_class == ERR_DOUBLE_CLEAN);
  cover_data_double_dirty :
  cover property (report_data && err_report.err_class == ERR_DOUBLE_DIRTY);
  cover_fill_error_report :
  cover property (err_valid && err_report.err_class == ERR_MEM_READ);
  cover_write_error_report :
  cover property (err_valid && err_report.err_class == ERR_MEM_WRITE);

  // A write-back that leaves memory's bytes in the failed words of a clean line
  cover_write_strobed :
  cover property (w_valid && w_ready && w_strb != '1);

  // Lost-line list
  cover_lost_insert :
  cover property (lost_insert);
  cover_lost_overflow :
  cover property (lost_overflow);
  cover_lost_clear :
  cover property (lost_clear);

  // Scrubber and corrections
  cover_scrub_read :
  cover property (p1_valid && p1_op.pass == PASS_WORK
                                     && p1_op.work == WORK_SCRUB && !p1_op.by_line);
  cover_correction_pass :
  cover property (correct_pass);

  // Commit, with and without fills reserved under the old masks
  cover_commit_applied :
  cover property (apply_masks && fill_pending == '0);
  cover_commit_old_fills :
  cover property (apply_masks && fill_pending != '0);
  cover_commit_done :
  cover property (disable iff (!rst_n || was_reset) $rose(commit_done));

  // Walks by kind and scope
  logic maint;

  assign maint = walk_start && walk_cmd.kind != WORK_RETIRE;

  cover_walk_retire :
  cover property (walk_start && walk_cmd.kind == WORK_RETIRE);
  cover_walk_clean :
  cover property (maint && walk_cmd.kind == WORK_CLEAN);
  cover_walk_invalidate :
  cover property (maint && walk_cmd.kind == WORK_INVALIDATE);
  cover_walk_clean_invalidate :
  cover property (maint && walk_cmd.kind == WORK_CLEAN_INVALIDATE);
  cover_walk_entry :
  cover property (maint && walk_cmd.scope == WALK_ENTRY);
  cover_walk_all :
  cover property (maint && walk_cmd.scope == WALK_ALL);
  cover_walk_range :
  cover property (maint && walk_cmd.scope == WALK_RANGE);
  cover_walk_no_room :
  cover property (walk_busy && !walk_room);
  cover_walk_lost :
  cover property (walk_lost);

endmodule

bind fl2_bank fl2_bank_cov u_bank_cov (
    .clk(clk),
    .rst_n(rst_n),
    .mshr_wake_valid(mshr_wake_valid),
    .self_wake_valid(self_wake_valid),
    .rsp_valid(rsp.valid),
    .rsp_kind(rsp.rsp.kind),
    .mshr_free(mshr_free),
    .wb_free(wb_free),
    .data_double(errors.data_double),
    .err_valid(cfg.err_valid),
    .err_report(cfg.err_report),
    .lost_insert(lost_insert),
    .lost_overflow(cfg.lost_overflow),
    .lost_clear(cfg.lost_clear),
    .w_valid(mem.w_valid),
    .w_ready(mem.w_ready),
    .w_strb(mem.w_strb),
    .p1_valid(p1_valid),
    .p1_op(p1_op),
    .correct_pass(correct_pass),
    .apply_masks(apply_masks),
    .fill_pending(fill_pending),
    .commit_done(commit_done),
    .walk_start(cfg.walk_start),
    .walk_cmd(cfg.walk_cmd),
    .walk_busy(walk_busy),
    .walk_room(walk_room),
    .walk_lost(cfg.walk_lost)
);
