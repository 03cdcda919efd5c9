// Tag and data arrays of one bank with their SECDED codes
//
// Every tag entry and every 64-bit data word is encoded on the way in and checked on
// the way out, so the bank only sees plain entries and data plus error flags. Tag rows
// come straight from the two-port macro through the decoders in the cycle after the
// read. Data macro output is registered first and decoded a cycle later, because the
// macro's clock-to-output leaves no room for the decoder. After reset we write every
// tag row invalid, one set per cycle, and ignore the bank until that is done.
module fl2_array_ctrl
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    fl2_array_if.array arr
);

  localparam int unsigned DATA_ROWS = SETS_PER_BANK * NUM_WAYS;

  // Tag initialisation
  logic init_done;
  set_idx_t init_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      init_set  <= '0;
    end else if (!init_done) begin
      init_set <= init_set + 1'b1;
      if (init_set == set_idx_t'(SETS_PER_BANK - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  assign arr.init_done = init_done;

  // Tag write encoding
  logic [TAG_ROW_W-1:0] tag_wr_code;
  logic [TAG_ROW_W-1:0] tag_init_code;
  logic [TAG_ROW_W-1:0] tag_ram_wdata;
  logic tag_ram_wr_en;
  set_idx_t tag_ram_wr_set;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_tag_enc
    logic [TAG_CHECK_W-1:0] wr_check;
    logic [TAG_CHECK_W-1:0] init_check;

    fl2_secded_enc #(
        .DATA_W(TAG_ENTRY_W)
    ) u_wr_enc (
        .data (arr.tag_wr_row[way]),
        .check(wr_check)
    );

    fl2_secded_enc #(
        .DATA_W(TAG_ENTRY_W)
    ) u_init_enc (
        .data ('0),
        .check(init_check)
    );

    assign tag_wr_code[way*TAG_CODE_W+:TAG_CODE_W]   = {wr_check, arr.tag_wr_row[way]};
    assign tag_init_code[way*TAG_CODE_W+:TAG_CODE_W] = {init_check, TAG_ENTRY_W'(0)};
  end

  assign tag_ram_wr_en  = !init_done || arr.tag_wr_en;
  assign tag_ram_wr_set = init_done ? arr.tag_wr_set : init_set;
  assign tag_ram_wdata  = init_done ? tag_wr_code : tag_init_code;

  // Tag array
  logic [TAG_ROW_W-1:0] tag_ram_rdata;

  fl2_sram_2p #(
      .DEPTH(SETS_PER_BANK),
      .WIDTH(TAG_ROW_W)
  ) u_tag_ram (
      .clk(clk),
      .rd_en(init_done && arr.tag_rd_en),
      .rd_addr(arr.tag_rd_set),
      .rd_data(tag_ram_rdata),
      .wr_en(tag_ram_wr_en),
      .wr_addr(tag_ram_wr_set),
      .wr_data(tag_ram_wdata)
  );

  // Tag read checking
  for (genvar way = 0; way < NUM_WAYS; way++) begin : gen_tag_dec
    tag_entry_t raw_entry;
    logic [TAG_CHECK_W-1:0] raw_check;

    assign {raw_check, raw_entry} = tag_ram_rdata[way*TAG_CODE_W+:TAG_CODE_W];
    assign arr.tag_rd_raw[way] = raw_entry;

    fl2_secded_dec #(
        .DATA_W(TAG_ENTRY_W)
    ) u_dec (
        .data(raw_entry),
        .check(raw_check),
        .corrected(arr.tag_rd_fixed[way]),
        .single_error(arr.tag_rd_single[way]),
        .double_error(arr.tag_rd_double[way])
    );
  end

  // Data write encoding
  logic [DATA_ROW_W-1:0] data_ram_wdata;
  logic [DATA_ROW_W-1:0] data_ram_wmask;

  for (genvar word = 0; word < WORDS_PER_LINE; word++) begin : gen_data_enc
    logic [WORD_CHECK_W-1:0] check;

    fl2_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data (arr.data_wdata[word*WORD_W+:WORD_W]),
        .check(check)
    );

    assign data_ram_wdata[word*WORD_W+:WORD_W] = arr.data_wdata[word*WORD_W+:WORD_W];
    assign data_ram_wdata[LINE_W+word*WORD_CHECK_W+:WORD_CHECK_W] = check;
    assign data_ram_wmask[word*WORD_W+:WORD_W] = {WORD_W{arr.data_word_mask[word]}};
    assign data_ram_wmask[LINE_W+word*WORD_CHECK_W+:WORD_CHECK_W] = {
      WORD_CHECK_W{arr.data_word_mask[word]}
    };
  end

  // Data array
  logic data_ram_en;
  logic [DATA_ROW_W-1:0] data_ram_rdata;

  assign data_ram_en = init_done && arr.data_en;

  fl2_sram_1p #(
      .DEPTH(DATA_ROWS),
      .WIDTH(DATA_ROW_W)
  ) u_data_ram (
      .clk(clk),
      .en(data_ram_en),
      .we(arr.data_we),
      .addr(arr.data_row),
      .wmask(data_ram_wmask),
      .wdata(data_ram_wdata),
      .rdata(data_ram_rdata)
  );

  // Macro output goes straight into this register
  logic data_read_pending;
  logic [DATA_ROW_W-1:0] data_read_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_read_pending <= 1'b0;
    end else begin
      data_read_pending <= data_ram_en && !arr.data_we;
    end
  end

  always_ff @(posedge clk) begin
    if (data_read_pending) begin
      data_read_row <= data_ram_rdata;
    end
  end

  // Data read checking
  for (genvar word = 0; word < WORDS_PER_LINE; word++) begin : gen_data_dec
    fl2_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .data(data_read_row[word*WORD_W+:WORD_W]),
        .check(data_read_row[LINE_W+word*WORD_CHECK_W+:WORD_CHECK_W]),
        .corrected(arr.data_rdata[word*WORD_W+:WORD_W]),
        .single_error(arr.data_rd_single[word]),
        .double_error(arr.data_rd_double[word])
    );
  end

endmodule
