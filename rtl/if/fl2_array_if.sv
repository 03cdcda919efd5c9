// Bank pipeline access to its tag and data arrays
//
// A tag read issued in cycle t returns the row in cycle t+1, raw and corrected, with
// per-way error flags. A data read issued in cycle t is registered at the end of t+1
// and returned decoded and corrected in cycle t+2. Writes are encoded here, so the
// bank only ever sees entries and plain data. word_mask selects the 64-bit words
// written; a partial word must be merged by the bank before it is written.
interface fl2_array_if;
  import fl2_pkg::*;

  logic init_done;

  logic tag_rd_en;
  set_idx_t tag_rd_set;
  tag_row_t tag_rd_raw;
  tag_row_t tag_rd_fixed;
  way_mask_t tag_rd_single;
  way_mask_t tag_rd_double;

  logic tag_wr_en;
  set_idx_t tag_wr_set;
  tag_row_t tag_wr_row;

  logic data_en;
  logic data_we;
  logic [ROW_W-1:0] data_row;
  logic [WORDS_PER_LINE-1:0] data_word_mask;
  line_data_t data_wdata;
  line_data_t data_rdata;
  logic [WORDS_PER_LINE-1:0] data_rd_single;
  logic [WORDS_PER_LINE-1:0] data_rd_double;

  modport bank(
      input init_done,
      output tag_rd_en,
      output tag_rd_set,
      input tag_rd_raw,
      input tag_rd_fixed,
      input tag_rd_single,
      input tag_rd_double,
      output tag_wr_en,
      output tag_wr_set,
      output tag_wr_row,
      output data_en,
      output data_we,
      output data_row,
      output data_word_mask,
      output data_wdata,
      input data_rdata,
      input data_rd_single,
      input data_rd_double
  );

  modport array(
      output init_done,
      input tag_rd_en,
      input tag_rd_set,
      output tag_rd_raw,
      output tag_rd_fixed,
      output tag_rd_single,
      output tag_rd_double,
      input tag_wr_en,
      input tag_wr_set,
      input tag_wr_row,
      input data_en,
      input data_we,
      input data_row,
      input data_word_mask,
      input data_wdata,
      output data_rdata,
      output data_rd_single,
      output data_rd_double
  );
endinterface
