// P1 and P2 of the bank pipeline, the decision and the update that applies it
module fl2_bank_resolve
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Set read in P0
    input logic p0_valid,
    input set_idx_t p0_set,

    // P1 operation
    input logic p1_valid,
    input pipe_op_t p1_op,
    input line_data_t p1_data,
    input line_strb_t p1_strb,
    input cam_t p1_cam,
    input mshr_info_t p1_info,
    input logic p1_lost,

    // Tag row read in P0
    input tag_row_t  tag_rd_raw,
    input tag_row_t  tag_rd_fixed,
    input way_mask_t tag_rd_single,
    input way_mask_t tag_rd_double,

    // Allocation policy
    input way_mask_t [NUM_CORES-1:0] mask_active,
    input way_mask_t retired,
    input way_mask_t retiring,

    // Way walker
    input line_addr_t walk_first,
    input line_addr_t walk_last,
    input logic [NUM_MSHRS-1:0] work_mshrs,
    output logic p2_walk,
    output logic p2_walk_revisit,

    // Victim choice
    output set_idx_t plru_set,
    output way_mask_t plru_candidates,
    input way_idx_t plru_victim,
    output logic plru_touch,
    output set_idx_t plru_touch_set,
    output way_idx_t plru_touch_way,

    // Arrays
    output logic tag_wr_en,
    output set_idx_t tag_wr_set,
    output tag_row_t tag_wr_row,
    output logic data_en,
    output logic data_we,
    output logic [ROW_W-1:0] data_row,
    output word_mask_t data_word_mask,
    output line_data_t data_wdata,

    // MSHR and write-back buffer in P2
    input mshr_idx_t mshr_free_idx,
    input logic [MSHR_COUNT_W-1:0] mshr_free_count,
    input mshr_idx_t mshr_busy_idx,
    input wb_idx_t wb_free_idx,
    input line_data_t staging,
    output mshr_cmd_t mshr_cmd,
    output wb_alloc_t wb_alloc,
    output logic wb_read,
    output wb_idx_t wb_read_entry,
    output logic wb_merge_pending,

    // Handed to P3
    output logic p2_valid,
    output line_addr_t p2_line,
    output core_idx_t p2_port,
    output slot_idx_t p2_slot,
    output op_e p2_opcode,
    output logic p2_partial,
    output logic p2_alloc_mshr,
    output logic p2_alloc_wb,
    output logic d_rsp_valid,
    output rsp_kind_e d_rsp_kind,
    output logic d_rsp_error,
    output logic d_rsp_shared,
    output mshr_idx_t d_rsp_mshr,
    output logic d_rsp_line,
    output logic d_self_wake,
    output logic d_read,
    output logic d_to_wb,
    output wb_idx_t d_wb_entry,
    output logic d_to_stage,
    output logic d_merge,
    output logic d_base_wb,
    output logic d_blend,
    output logic d_base_line,
    output line_data_t d_data,
    output line_strb_t d_strb,

    output logic p1_victim_choice,
    output logic tag_single_event,
    output logic tag_double_event
);

  logic p1_override;
  tag_row_t override_row;
  logic [SETS_PER_BANK-1:0] failed_sets;
  logic override_used;
  logic data_read;
  logic [ROW_W-1:0] data_read_row;
  logic p2_tag_we;
  logic p2_entry_we;
  set_idx_t p2_set;
  tag_row_t p2_row;
  way_idx_t p2_way;
  tag_entry_t p2_entry;
  logic p2_data_we;
  logic p2_from_staging;
  word_mask_t p2_word_mask;
  mshr_cmd_t p2_mcmd;
  wb_alloc_t p2_wb;
  logic p2_touch;
  mshr_idx_t p2_rsp_mshr;
  logic p2_rsp_from_alloc;
  logic p2_wb_from_alloc;
  wb_idx_t p2_wb_entry;
  logic p2_wb_read;
  logic p2_fail;
  logic p2_override;

  fl2_bank_decide #(
      .BANK_ID(BANK_ID)
  ) u_decide (
      .clk(clk),
      .rst_n(rst_n),
      .p1_valid(p1_valid),
      .p1_op(p1_op),
      .p1_data(p1_data),
      .p1_strb(p1_strb),
      .p1_cam(p1_cam),
      .p1_info(p1_info),
      .p1_lost(p1_lost),
      .tag_rd_raw(tag_rd_raw),
      .tag_rd_fixed(tag_rd_fixed),
      .tag_rd_single(tag_rd_single),
      .tag_rd_double(tag_rd_double),
      .p1_override(p1_override),
      .override_row(override_row),
      .failed_sets(failed_sets),
      .override_used(override_used),
      .mask_active(mask_active),
      .retired(retired),
      .retiring(retiring),
      .walk_first(walk_first),
      .walk_last(walk_last),
      .work_mshrs(work_mshrs),
      .plru_set(plru_set),
      .plru_candidates(plru_candidates),
      .plru_victim(plru_victim),
      .data_read(data_read),
      .data_read_row(data_read_row),
      .wb_read(wb_read),
      .wb_read_entry(wb_read_entry),
      .mshr_free_count(mshr_free_count),
      .mshr_busy_idx(mshr_busy_idx),
      .p2_valid(p2_valid),
      .p2_tag_we(p2_tag_we),
      .p2_entry_we(p2_entry_we),
      .p2_set(p2_set),
      .p2_row(p2_row),
      .p2_way(p2_way),
      .p2_entry(p2_entry),
      .p2_data_we(p2_data_we),
      .p2_from_staging(p2_from_staging),
      .p2_word_mask(p2_word_mask),
      .p2_mcmd(p2_mcmd),
      .p2_wb(p2_wb),
      .p2_touch(p2_touch),
      .p2_rsp_mshr(p2_rsp_mshr),
      .p2_rsp_from_alloc(p2_rsp_from_alloc),
      .p2_wb_from_alloc(p2_wb_from_alloc),
      .p2_wb_entry(p2_wb_entry),
      .p2_wb_read(p2_wb_read),
      .p2_fail(p2_fail),
      .p2_override(p2_override),
      .p2_line(p2_line),
      .p2_port(p2_port),
      .p2_slot(p2_slot),
      .p2_opcode(p2_opcode),
      .p2_partial(p2_partial),
      .p2_alloc_mshr(p2_alloc_mshr),
      .p2_alloc_wb(p2_alloc_wb),
      .d_rsp_valid(d_rsp_valid),
      .d_rsp_kind(d_rsp_kind),
      .d_rsp_error(d_rsp_error),
      .d_rsp_shared(d_rsp_shared),
      .d_rsp_line(d_rsp_line),
      .d_self_wake(d_self_wake),
      .d_read(d_read),
      .d_to_wb(d_to_wb),
      .d_to_stage(d_to_stage),
      .d_merge(d_merge),
      .d_base_wb(d_base_wb),
      .d_blend(d_blend),
      .d_base_line(d_base_line),
      .d_data(d_data),
      .d_strb(d_strb),
      .p2_walk(p2_walk),
      .p2_walk_revisit(p2_walk_revisit),
      .p1_victim_choice(p1_victim_choice),
      .tag_single_event(tag_single_event),
      .tag_double_event(tag_double_event)
  );

  fl2_bank_update u_update (
      .clk(clk),
      .rst_n(rst_n),
      .p0_valid(p0_valid),
      .p0_set(p0_set),
      .data_read(data_read),
      .data_read_row(data_read_row),
      .wb_read(wb_read),
      .p2_tag_we(p2_tag_we),
      .p2_entry_we(p2_entry_we),
      .p2_set(p2_set),
      .p2_row(p2_row),
      .p2_way(p2_way),
      .p2_entry(p2_entry),
      .p2_data_we(p2_data_we),
      .p2_from_staging(p2_from_staging),
      .p2_word_mask(p2_word_mask),
      .p2_data(d_data),
      .p2_mcmd(p2_mcmd),
      .p2_wb(p2_wb),
      .p2_touch(p2_touch),
      .p2_rsp_mshr(p2_rsp_mshr),
      .p2_rsp_from_alloc(p2_rsp_from_alloc),
      .p2_wb_from_alloc(p2_wb_from_alloc),
      .p2_wb_entry(p2_wb_entry),
      .p2_wb_read(p2_wb_read),
      .p2_fail(p2_fail),
      .p2_override(p2_override),
      .override_used(override_used),
      .p1_override(p1_override),
      .override_row(override_row),
      .failed_sets(failed_sets),
      .tag_wr_en(tag_wr_en),
      .tag_wr_set(tag_wr_set),
      .tag_wr_row(tag_wr_row),
      .data_en(data_en),
      .data_we(data_we),
      .data_row(data_row),
      .data_word_mask(data_word_mask),
      .data_wdata(data_wdata),
      .plru_touch(plru_touch),
      .plru_touch_set(plru_touch_set),
      .plru_touch_way(plru_touch_way),
      .mshr_free_idx(mshr_free_idx),
      .wb_free_idx(wb_free_idx),
      .staging(staging),
      .mshr_cmd(mshr_cmd),
      .wb_alloc(wb_alloc),
      .wb_merge_pending(wb_merge_pending),
      .d_rsp_mshr(d_rsp_mshr),
      .d_wb_entry(d_wb_entry)
  );

endmodule
