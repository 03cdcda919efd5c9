// Single-port RAM with a bit mask
//
// Arrays over 4,096 bits are tiled from IHP SG13G2 single-port macros in 64-bit
// columns, using the shallowest macro that holds DEPTH rows, and smaller ones are kept
// in flops. Read data appears in the cycle after the read and holds until the next read.
module fl2_sram_1p #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] wmask,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // Macro choice
  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned COLUMN_W = 64;
  localparam int unsigned COLUMNS = (WIDTH + COLUMN_W - 1) / COLUMN_W;
  localparam int unsigned PADDED_W = COLUMNS * COLUMN_W;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_LIMIT;
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 :
      (DEPTH <= 512) ? 512 : (DEPTH <= 1024) ? 1024 : 2048;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);

  // Padding bits get zero data and a zero mask
  function automatic logic [COLUMN_W-1:0] column_slice(logic [WIDTH-1:0] value,
                                                       int unsigned column);
    logic [PADDED_W-1:0] padded;
    padded = PADDED_W'(value);
    return padded[column*COLUMN_W+:COLUMN_W];
  endfunction

  logic read;

  assign read = en && !we;

  if (!USE_MACRO) begin : gen_flops
    // The testbench back door also writes the array, so this is a plain always block
    /* verilator lint_off MULTIDRIVEN */
    logic [WIDTH-1:0] mem[DEPTH];
    /* verilator lint_on MULTIDRIVEN */

    always @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= (mem[addr] & ~wmask) | (wdata & wmask);
      end
      if (read) begin
        rdata <= mem[addr];
      end
    end

`ifdef FL2_SRAM_BACKDOOR
    // Testbench mirror of the flops, with back-door writes applied between edges
    /* verilator lint_off UNUSEDSIGNAL */
    int unsigned backdoor_id;
    int unsigned poke_row;
    fl2_sram_backdoor_pkg::bd_row_t poke_value;
    /* verilator lint_on UNUSEDSIGNAL */

    initial begin : backdoor
      backdoor_id = fl2_sram_backdoor_pkg::bd_flop_register($sformatf("%m"), DEPTH, WIDTH);
      for (int unsigned row = 0; row < DEPTH; row++) begin
        fl2_sram_backdoor_pkg::bd_flop_mirror(backdoor_id, row,
                                              fl2_sram_backdoor_pkg::bd_row_t'(mem[row]));
      end
    end

    always @(posedge clk) begin
      if (en && we) begin
        fl2_sram_backdoor_pkg::bd_flop_mirror(
            backdoor_id, 32'(addr),
            fl2_sram_backdoor_pkg::bd_row_t'(WIDTH'((mem[addr] & ~wmask) | (wdata & wmask))));
      end
    end

    always @(fl2_sram_backdoor_pkg::bd_poke_count) begin
      while (fl2_sram_backdoor_pkg::bd_flop_take_poke(backdoor_id, poke_row, poke_value)) begin
          mem[ADDR_W'(poke_row)] <= poke_value[WIDTH-1:0];
          end
    end
`endif
  end else if (MACRO_DEPTH == 64) begin : gen_macro
    logic [PADDED_W-1:0] column_rdata;
    logic [PADDED_W-WIDTH:0] unused_padding;

    for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
      RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(read),
          .A_ADDR(MACRO_ADDR_W'(addr)),
          .A_DIN(column_slice(wdata, column)),
          .A_DLY(1'b1),
          .A_DOUT(column_rdata[column*COLUMN_W+:COLUMN_W]),
          .A_BM(column_slice(wmask, column)),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end

    assign {unused_padding, rdata} = {1'b0, column_rdata};
  end else if (MACRO_DEPTH == 256) begin : gen_macro
    logic [PADDED_W-1:0] column_rdata;
    logic [PADDED_W-WIDTH:0] unused_padding;

    for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
      RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(read),
          .A_ADDR(MACRO_ADDR_W'(addr)),
          .A_DIN(column_slice(wdata, column)),
          .A_DLY(1'b1),
          .A_DOUT(column_rdata[column*COLUMN_W+:COLUMN_W]),
          .A_BM(column_slice(wmask, column)),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end

    assign {unused_padding, rdata} = {1'b0, column_rdata};
  end else if (MACRO_DEPTH == 512) begin : gen_macro
    logic [PADDED_W-1:0] column_rdata;
    logic [PADDED_W-WIDTH:0] unused_padding;

    for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
      RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(read),
          .A_ADDR(MACRO_ADDR_W'(addr)),
          .A_DIN(column_slice(wdata, column)),
          .A_DLY(1'b1),
          .A_DOUT(column_rdata[column*COLUMN_W+:COLUMN_W]),
          .A_BM(column_slice(wmask, column)),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end

    assign {unused_padding, rdata} = {1'b0, column_rdata};
  end else if (MACRO_DEPTH == 1024) begin : gen_macro
    logic [PADDED_W-1:0] column_rdata;
    logic [PADDED_W-WIDTH:0] unused_padding;

    for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(read),
          .A_ADDR(MACRO_ADDR_W'(addr)),
          .A_DIN(column_slice(wdata, column)),
          .A_DLY(1'b1),
          .A_DOUT(column_rdata[column*COLUMN_W+:COLUMN_W]),
          .A_BM(column_slice(wmask, column)),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end

    assign {unused_padding, rdata} = {1'b0, column_rdata};
  end else if (MACRO_DEPTH == 2048) begin : gen_macro
    logic [PADDED_W-1:0] column_rdata;
    logic [PADDED_W-WIDTH:0] unused_padding;

    for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(read),
          .A_ADDR(MACRO_ADDR_W'(addr)),
          .A_DIN(column_slice(wdata, column)),
          .A_DLY(1'b1),
          .A_DOUT(column_rdata[column*COLUMN_W+:COLUMN_W]),
          .A_BM(column_slice(wmask, column)),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end

    assign {unused_padding, rdata} = {1'b0, column_rdata};
  end

  if (USE_MACRO && DEPTH > 2048) begin : gen_too_deep
    $fatal(1, "fl2_sram_1p: %0d rows exceed the deepest macro", DEPTH);
  end

`ifdef FL2_SRAM_BACKDOOR
  initial begin : backdoor
    fl2_sram_backdoor_pkg::bd_register_wrapper($sformatf("%m"), DEPTH, WIDTH);
  end
`endif

endmodule
