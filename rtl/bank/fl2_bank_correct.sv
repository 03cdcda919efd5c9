// Write-back of corrected data after a single-bit data error
//
// Any data read whose line decodes with single-bit errors only leaves its corrected copy
// here, and the scrubber is asked for a correction pass on that line. The pass writes the
// copy in its own P1 slot, which is free because the arbiter never lets an operation
// into P1 while the one in P2 writes. A data write to the same row after the read makes
// the copy stale, so a newer write is never overwritten.
module fl2_bank_correct
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Reads of the pipeline, from P1 to the decoded data in P3, with the entry of the line
    // in P2
    input logic read,
    input logic [ROW_W-1:0] read_row,
    input tag_t read_tag,
    input logic read_checked,
    input line_data_t rdata,
    input word_mask_t rd_single,
    input word_mask_t rd_double,

    // Correction pass in P1
    input logic correct_pass,

    // Data RAM port of the pipeline and of the array
    input logic pipe_en,
    input logic pipe_we,
    input logic [ROW_W-1:0] pipe_row,
    input logic [ROW_W-1:0] pipe_write_row,
    input word_mask_t pipe_word_mask,
    input line_data_t pipe_wdata,
    output logic data_en,
    output logic data_we,
    output logic [ROW_W-1:0] data_row,
    output word_mask_t data_word_mask,
    output line_data_t data_wdata,

    // Request to the scrubber
    output logic correct_valid,
    output line_addr_t correct_line
);

  typedef struct packed {
    logic read;
    logic stale;
    logic [ROW_W-1:0] row;
  } tracked_read_t;

  // Data writes seen at the array, the correction write included. The row is taken from
  // registers only, because the pipeline's row mux also carries the late P1 read row.
  logic write_seen;
  logic [ROW_W-1:0] write_row;

  assign write_seen = data_en && data_we;

  function automatic logic overwrites(logic [ROW_W-1:0] row);
    return write_seen && write_row == row;
  endfunction

  // Reads on their way to P3
  tracked_read_t p2_read;
  tracked_read_t p3_read;
  logic p3_checked;
  tag_t p3_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_read <= '0;
      p3_read <= '0;
      p3_checked <= 1'b0;
      p3_tag <= '0;
    end else begin
      p2_read.read <= read;
      p2_read.stale <= 1'b0;
      p2_read.row <= read_row;
      p3_read <= p2_read;
      p3_read.stale <= p2_read.stale || overwrites(p2_read.row);
      p3_checked <= read_checked;
      p3_tag <= read_tag;
    end
  end

  // Corrected copy
  logic fix_valid;
  logic [ROW_W-1:0] fix_row;
  line_data_t fix_data;
  logic capture;
  logic fix_write;

  assign capture = p3_read.read && p3_checked && !p3_read.stale
      && !overwrites(p3_read.row) && rd_single != '0 && rd_double == '0 && !fix_valid;

  assign fix_write = correct_pass && fix_valid;
  assign write_row = fix_write ? fix_row : pipe_write_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fix_valid <= 1'b0;
    end else if (capture) begin
      fix_valid <= 1'b1;
    end else if (fix_write || overwrites(fix_row)) begin
      fix_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      fix_row  <= p3_read.row;
      fix_data <= rdata;
    end
  end

  assign correct_valid = capture;
  assign correct_line = make_line(p3_tag, p3_read.row[ROW_W-1:WAY_W], BANK_ID);

  // Data RAM port
  assign data_en = pipe_en || fix_write;
  assign data_we = fix_write || pipe_we;
  assign data_row = fix_write ? fix_row : pipe_row;
  assign data_word_mask = fix_write ? '1 : pipe_word_mask;
  assign data_wdata = fix_write ? fix_data : pipe_wdata;

endmodule
