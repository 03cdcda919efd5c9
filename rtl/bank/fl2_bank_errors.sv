// Error reports of one bank for the error log
//
// We rebuild each report from what the pipeline already carries: the tag row checked in
// P1, the data row read in P1 with its tag entry carried to P3 where the decode is known,
// the line each MSHR asked memory for, and the line of a write that came back with an
// error. fl2_err_queue then sends them one per cycle. The same P3 record tells whether a
// failed data row belongs to a clean line, which is then refetched.
module fl2_bank_errors
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input logic clk,
    input logic rst_n,
    input way_mask_t ignored,

    // Tag row and data read of the operation in P1
    input line_addr_t p1_line,
    input tag_row_t tag_rd_raw,
    input tag_row_t tag_rd_fixed,
    input way_mask_t tag_rd_single,
    input way_mask_t tag_rd_double,
    input logic pipe_data_en,
    input logic pipe_data_we,
    input logic [ROW_W-1:0] pipe_data_row,
    // Entry of the line read, a cycle after the read
    output tag_t read_tag,
    output logic read_checked,

    // Refetch of a failed clean line
    input logic refetch_event,
    input logic merge_start,
    input logic refetch_busy,
    input line_addr_t refetch_queued,
    input way_idx_t refetch_queued_way,
    output logic read_clean,
    output logic refetch_valid,
    output line_addr_t refetch_line,
    output way_idx_t refetch_way,

    // Error events and the lines they need
    input bank_errors_t events,
    input logic ar_valid,
    input logic ar_ready,
    input mshr_idx_t ar_id,
    input line_addr_t ar_line,
    input logic r_valid,
    input logic r_ready,
    input mshr_idx_t r_id,
    input logic r_last,
    input line_addr_t write_error_line,

    // To the error log
    output logic report_valid,
    output err_report_t report
);

  // Tag errors seen in P1 and reported from P2, lowest way first
  way_mask_t p1_tag_single;
  way_mask_t p1_tag_double;
  way_idx_t p1_single_way;
  way_idx_t p1_double_way;
  set_idx_t p2_error_set;
  way_idx_t p2_single_way;
  way_idx_t p2_double_way;
  tag_t p2_single_tag;

  assign p1_tag_single = tag_rd_single & ~ignored;
  assign p1_tag_double = tag_rd_double & ~ignored;

  always_comb begin
    p1_single_way = '0;
    p1_double_way = '0;
    for (int w = int'(NUM_WAYS) - 1; w >= 0; w--) begin
      if (p1_tag_single[w]) p1_single_way = way_idx_t'(w);
      if (p1_tag_double[w]) p1_double_way = way_idx_t'(w);
    end
  end

  always_ff @(posedge clk) begin
    p2_error_set  <= line_set(p1_line);
    p2_single_way <= p1_single_way;
    p2_double_way <= p1_double_way;
    p2_single_tag <= tag_rd_fixed[p1_single_way].tag;
  end

  // Data reads carried to P3, where their decode is known. The read way settles late in
  // P1, after the victim choice, so we register the tag fields of every way and pick the
  // entry in P2.
  typedef struct packed {
    logic valid;
    logic dirty;
    tag_t tag;
  } read_entry_t;

  typedef struct packed {
    logic read;
    set_idx_t set;
    way_idx_t way;
  } data_read_t;

  data_read_t p1_data_read;
  data_read_t p2_data_read;
  data_read_t p3_data_read;
  read_entry_t [NUM_WAYS-1:0] p2_row_entries;
  read_entry_t p2_read_entry;
  read_entry_t p3_read_entry;

  always_comb begin
    p1_data_read.read = pipe_data_en && !pipe_data_we;
    p1_data_read.set = pipe_data_row[ROW_W-1:WAY_W];
    p1_data_read.way = pipe_data_row[WAY_W-1:0];
  end

  always_ff @(posedge clk) begin
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      p2_row_entries[w].valid <= tag_rd_raw[w].valid && !ignored[w];
      p2_row_entries[w].dirty <= tag_rd_raw[w].dirty;
      p2_row_entries[w].tag <= tag_rd_raw[w].tag;
    end
  end

  assign p2_read_entry = p2_row_entries[p2_data_read.way];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_data_read <= '0;
      p3_data_read <= '0;
      p3_read_entry <= '0;
    end else begin
      p2_data_read <= p1_data_read;
      p3_data_read <= p2_data_read;
      p3_read_entry <= p2_read_entry;
    end
  end

  // Memory read errors, one report per burst with the line its MSHR asked for
  line_addr_t fill_line[NUM_MSHRS];
  logic [NUM_MSHRS-1:0] fill_failed;
  logic r_last_take;
  logic fill_report;

  assign r_last_take = r_valid && r_ready && r_last;
  assign fill_report = r_last_take && (events.fill_error || fill_failed[r_id]);

  always_ff @(posedge clk) begin
    if (ar_valid && ar_ready) begin
      fill_line[ar_id] <= ar_line;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_failed <= '0;
    end else if (r_last_take) begin
      fill_failed[r_id] <= 1'b0;
    end else if (events.fill_error) begin
      fill_failed[r_id] <= 1'b1;
    end
  end

  // Error reports to the log
  localparam int unsigned ERR_SOURCES = 5;
  localparam int unsigned SOURCE_TAG_DOUBLE = 0;
  localparam int unsigned SOURCE_TAG_SINGLE = 1;
  localparam int unsigned SOURCE_DATA = 2;
  localparam int unsigned SOURCE_FILL = 3;
  localparam int unsigned SOURCE_WRITE = 4;

  logic [ERR_SOURCES-1:0] err_found;
  err_report_t [ERR_SOURCES-1:0] err_found_report;
  logic data_error;

  // A repeated read of a line whose refetch is still queued finds the same failure, which
  // was reported once already
  logic refetch_repeat;
  line_addr_t p3_read_line;

  assign p3_read_line = make_line(p3_read_entry.tag, p3_data_read.set, BANK_ID);
  assign refetch_repeat = events.data_double && refetch_busy
      && refetch_queued_way == p3_data_read.way && refetch_queued == p3_read_line;
  assign data_error = (events.data_single || events.data_double) && p3_data_read.read
      && p3_read_entry.valid && !refetch_repeat;

  always_comb begin
    err_found = '0;
    err_found[SOURCE_TAG_DOUBLE] = events.tag_double;
    err_found[SOURCE_TAG_SINGLE] = events.tag_single;
    err_found[SOURCE_DATA] = data_error;
    err_found[SOURCE_FILL] = fill_report;
    err_found[SOURCE_WRITE] = events.write_error;

    // A tag double-bit error loses the address, so none is given
    err_found_report[SOURCE_TAG_DOUBLE] = '{
        err_class: ERR_TAG_DOUBLE,
        array: ERR_ARRAY_TAG,
        set: p2_error_set,
        way: p2_double_way,
        line: '0
    };
    err_found_report[SOURCE_TAG_SINGLE] = '{
        err_class: ERR_CORRECTED,
        array: ERR_ARRAY_TAG,
        set: p2_error_set,
        way: p2_single_way,
        line: make_line(p2_single_tag, p2_error_set, BANK_ID)
    };
    err_found_report[SOURCE_DATA] = '{
        err_class: !events.data_double ? ERR_CORRECTED
            : p3_read_entry.dirty ? ERR_DOUBLE_DIRTY : ERR_DOUBLE_CLEAN,
        array: ERR_ARRAY_DATA,
        set: p3_data_read.set,
        way: p3_data_read.way,
        line: make_line(p3_read_entry.tag, p3_data_read.set, BANK_ID)
    };
    err_found_report[SOURCE_FILL] = '{
        err_class: ERR_MEM_READ,
        array: ERR_ARRAY_MEMORY,
        set: line_set(fill_line[r_id]),
        way: '0,
        line: fill_line[r_id]
    };
    err_found_report[SOURCE_WRITE] = '{
        err_class: ERR_MEM_WRITE,
        array: ERR_ARRAY_MEMORY,
        set: line_set(write_error_line),
        way: '0,
        line: write_error_line
    };
  end

  fl2_err_queue #(
      .SOURCES(ERR_SOURCES)
  ) u_err_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(err_found),
      .in_report(err_found_report),
      .out_valid(report_valid),
      .out_report(report)
  );

  assign read_tag = p2_read_entry.tag;
  assign read_checked = p2_read_entry.valid;

  // Refetch. A merge read into a line that another MSHR holds queues none, because that
  // MSHR reads the line from memory itself when the merge finds a failed word.
  logic p3_merge_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p3_merge_start <= 1'b0;
    end else begin
      p3_merge_start <= merge_start;
    end
  end

  assign read_clean = p3_data_read.read && p3_read_entry.valid && !p3_read_entry.dirty;
  assign refetch_valid = refetch_event && read_clean && !p3_merge_start;
  assign refetch_line = p3_read_line;
  assign refetch_way = p3_data_read.way;

endmodule
