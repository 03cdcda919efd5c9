// Random front-door and back-door traffic on one two-port RAM wrapper
module fl2_sram_check_2p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter string PATH = "",
    parameter int unsigned OPERATIONS = 3000
) (
    input logic clk,
    output logic done,
    output int unsigned errors,
    output int unsigned checks
);
  import fl2_sram_backdoor_pkg::*;

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;

  logic [WIDTH-1:0] expected[DEPTH];
  logic [WIDTH-1:0] last_read;
  bit read_seen;

  fl2_sram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  function automatic logic [WIDTH-1:0] random_bits();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int unsigned chunk = 0; chunk < WIDTH; chunk += 32)
    value = (value << 32) ^ WIDTH'($urandom);
    return value;
  endfunction

  function automatic void compare(string what, int unsigned row, logic [WIDTH-1:0] actual,
                                  logic [WIDTH-1:0] wanted);
    checks++;
    if (actual !== wanted) begin
      errors++;
      $error("%s %s row %0d: got %h, expected %h", PATH, what, row, actual, wanted);
    end
  endfunction

  function automatic logic [WIDTH-1:0] read_back_door(int unsigned row);
    return WIDTH'(bd_read_row(PATH, row));
  endfunction

  initial begin : run
    int unsigned read_row;
    int unsigned write_row;
    int unsigned ones;
    int unsigned bit_index;
    bit read_pending;
    logic [WIDTH-1:0] value;

    done = 1'b0;
    errors = 0;
    checks = 0;
    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    read_seen = 1'b0;
    read_pending = 1'b0;
    read_row = 0;
    @(negedge clk);

    // Power-up contents come from the back door
    if (bd_width(PATH) != WIDTH || bd_depth(PATH) != DEPTH) begin
      errors++;
      $error("%s registered as %0d x %0d", PATH, bd_depth(PATH), bd_width(PATH));
    end
    ones = 0;
    for (int unsigned row = 0; row < DEPTH; row++) begin
      expected[row] = read_back_door(row);
      ones += $countones(expected[row]);
    end
    if (DEPTH * WIDTH >= 1024 && (ones < DEPTH * WIDTH * 3 / 10 || ones > DEPTH * WIDTH * 7 / 10)) begin
      errors++;
      $error("%s power-up contents do not look random (%0d of %0d bits set)", PATH, ones,
             DEPTH * WIDTH);
    end

    for (int unsigned operation = 0; operation < OPERATIONS; operation++) begin
      read_row = $urandom_range(DEPTH - 1);
      write_row = $urandom_range(DEPTH - 1);
      rd_en = $urandom_range(1) == 1;
      wr_en = $urandom_range(1) == 1;

      // A read of the row written in the same cycle is undefined, so move the write
      if (rd_en && wr_en && write_row == read_row) wr_en = 1'b0;

      // Back door between clock edges
      case ($urandom_range(
          7
      ))
        0: begin
          value = random_bits();
          bd_write_row(PATH, write_row, bd_row_t'(value));
          expected[write_row] = value;
        end
        1: begin
          bit_index = (operation % 5 == 0) ? WIDTH - 1 : $urandom_range(WIDTH - 1);
          bd_flip(PATH, read_row, bit_index);
          expected[read_row][bit_index] = ~expected[read_row][bit_index];
        end
        2: compare("back door", write_row, read_back_door(write_row), expected[write_row]);
        default: ;
      endcase

      rd_addr = ADDR_W'(read_row);
      wr_addr = ADDR_W'(write_row);
      if (wr_en) begin
        wr_data = random_bits();
        expected[write_row] = wr_data;
      end
      read_pending = rd_en;
      if (read_pending) last_read = expected[read_row];
      @(negedge clk);

      if (read_pending) read_seen = 1'b1;
      if (read_seen) compare("read", read_row, rd_data, last_read);
    end

    rd_en = 1'b0;
    wr_en = 1'b0;
    for (int unsigned row = 0; row < DEPTH; row++) begin
      compare("final back door", row, read_back_door(row), expected[row]);
    end
    done = 1'b1;
  end

endmodule
