// Tag and data arrays of one bank with flat ports for the layout flow
module fl2_pnr_array
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output logic init_done,
    input logic tag_rd_en,
    input set_idx_t tag_rd_set,
    output tag_row_t tag_rd_raw,
    output tag_row_t tag_rd_fixed,
    output way_mask_t tag_rd_single,
    output way_mask_t tag_rd_double,
    input logic tag_wr_en,
    input set_idx_t tag_wr_set,
    input tag_row_t tag_wr_row,
    input logic data_en,
    input logic data_we,
    input logic [ROW_W-1:0] data_row,
    input logic [WORDS_PER_LINE-1:0] data_word_mask,
    input line_data_t data_wdata,
    output line_data_t data_rdata,
    output logic [WORDS_PER_LINE-1:0] data_rd_single,
    output logic [WORDS_PER_LINE-1:0] data_rd_double
);

  fl2_array_if arr ();

  assign init_done = arr.init_done;
  assign arr.tag_rd_en = tag_rd_en;
  assign arr.tag_rd_set = tag_rd_set;
  assign tag_rd_raw = arr.tag_rd_raw;
  assign tag_rd_fixed = arr.tag_rd_fixed;
  assign tag_rd_single = arr.tag_rd_single;
  assign tag_rd_double = arr.tag_rd_double;
  assign arr.tag_wr_en = tag_wr_en;
  assign arr.tag_wr_set = tag_wr_set;
  assign arr.tag_wr_row = tag_wr_row;
  assign arr.data_en = data_en;
  assign arr.data_we = data_we;
  assign arr.data_row = data_row;
  assign arr.data_word_mask = data_word_mask;
  assign arr.data_wdata = data_wdata;
  assign data_rdata = arr.data_rdata;
  assign data_rd_single = arr.data_rd_single;
  assign data_rd_double = arr.data_rd_double;

  fl2_array_ctrl u_array_ctrl (
      .clk  (clk),
      .rst_n(rst_n),
      .arr  (arr)
  );

endmodule
