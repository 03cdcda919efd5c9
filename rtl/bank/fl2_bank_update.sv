// P2 of the bank pipeline: tag, data, MSHR and write-back updates
//
// We apply the registered P1 decision. The tag row is written back whole, the data RAM
// is written or left to the P1 read, and the MSHR command and the write-back allocation
// receive their entry numbers. We also keep the failed sets and the corrected tag row
// that a repeat after a single-bit tag error reads instead of the RAM.
module fl2_bank_update
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Set read in P0
    input logic p0_valid,
    input set_idx_t p0_set,

    // Reads started in P1
    input logic data_read,
    input logic [ROW_W-1:0] data_read_row,
    input logic wb_read,

    // P2 registers
    input logic p2_tag_we,
    input logic p2_entry_we,
    input set_idx_t p2_set,
    input tag_row_t p2_row,
    input way_idx_t p2_way,
    input tag_entry_t p2_entry,
    input logic p2_data_we,
    input logic p2_from_staging,
    input word_mask_t p2_word_mask,
    input line_data_t p2_data,
    input mshr_cmd_t p2_mcmd,
    input wb_alloc_t p2_wb,
    input logic p2_touch,
    input mshr_idx_t p2_rsp_mshr,
    input logic p2_rsp_from_alloc,
    input logic p2_wb_from_alloc,
    input wb_idx_t p2_wb_entry,
    input logic p2_wb_read,
    input logic p2_fail,
    input logic p2_override,

    // Corrected row and failed sets for P1
    input logic override_used,
    output logic p1_override,
    output tag_row_t override_row,
    output logic [SETS_PER_BANK-1:0] failed_sets,

    // Arrays
    output logic tag_wr_en,
    output set_idx_t tag_wr_set,
    output tag_row_t tag_wr_row,
    output logic data_en,
    output logic data_we,
    output logic [ROW_W-1:0] data_row,
    output word_mask_t data_word_mask,
    output line_data_t data_wdata,

    // Victim choice
    output logic plru_touch,
    output set_idx_t plru_touch_set,
    output way_idx_t plru_touch_way,

    // MSHR and write-back buffer
    input mshr_idx_t mshr_free_idx,
    input wb_idx_t wb_free_idx,
    input line_data_t staging,
    output mshr_cmd_t mshr_cmd,
    output wb_alloc_t wb_alloc,
    output logic wb_merge_pending,

    // Entry numbers handed to P3
    output mshr_idx_t d_rsp_mshr,
    output wb_idx_t   d_wb_entry
);

  logic override_valid;
  logic override_fresh;
  set_idx_t override_set;
  logic override_load;

  // Tag row write
  always_comb begin
    tag_wr_row = p2_row;
    if (p2_entry_we) begin
      tag_wr_row[p2_way] = p2_entry;
    end
  end

  assign tag_wr_en = p2_tag_we;
  assign tag_wr_set = p2_set;

  // Data RAM: P1 read or P2 write, never both
  assign data_en = data_read || p2_data_we;
  assign data_we = p2_data_we;
  assign data_row = p2_data_we ? {p2_set, p2_way} : data_read_row;
  assign data_word_mask = p2_word_mask;
  assign data_wdata = p2_from_staging ? staging : p2_data;

  // MSHR and write-back entry
  mshr_idx_t alloc_idx;

  assign alloc_idx = p2_mcmd.alloc.takeover ? p2_mcmd.idx : mshr_free_idx;

  always_comb begin
    mshr_cmd = p2_mcmd;
    if (p2_mcmd.cmd == MCMD_ALLOC) begin
      mshr_cmd.idx = alloc_idx;
    end
    wb_alloc = p2_wb;
    wb_alloc.mshr = (p2_mcmd.cmd == MCMD_ALLOC) ? alloc_idx : p2_mcmd.idx;
  end

  assign plru_touch = p2_touch;
  assign plru_touch_set = p2_set;
  assign plru_touch_way = p2_way;

  assign d_rsp_mshr = p2_rsp_from_alloc ? alloc_idx : p2_rsp_mshr;
  assign d_wb_entry = p2_wb_from_alloc ? wb_free_idx : p2_wb_entry;

  // Snoop beats into the write-back buffer wait until the merged line is back
  assign wb_merge_pending = wb_read || p2_wb_read;

  // Failed sets and the corrected-row register
  assign override_load = p2_override && (!override_fresh || override_set == p2_set);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed_sets <= '0;
      override_valid <= 1'b0;
      override_fresh <= 1'b0;
      override_set <= '0;
      p1_override <= 1'b0;
    end else begin
      if (p2_fail) begin
        failed_sets[p2_set] <= 1'b1;
      end
      if (override_used) begin
        override_fresh <= 1'b0;
      end
      // A newer error waits until the held row has been used once, so two stuck
      // sets cannot keep stealing the register from each other
      p1_override <= p0_valid && (override_load ? p2_set == p0_set
          : override_valid && override_set == p0_set);
      if (override_load) begin
        override_valid <= 1'b1;
        override_fresh <= 1'b1;
        override_set   <= p2_set;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (override_load) begin
      override_row <= tag_wr_row;
    end else if (p2_tag_we && override_valid && override_set == p2_set) begin
      override_row <= tag_wr_row;
    end
  end

endmodule
