// Random front-door and back-door traffic on one single-port RAM wrapper
module fl2_sram_check_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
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

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wmask;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] expected[DEPTH];
  logic [WIDTH-1:0] last_read;
  bit read_seen;

  fl2_sram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wmask(wmask),
      .wdata(wdata),
      .rdata(rdata)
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
    int unsigned row;
    int unsigned read_row;
    int unsigned ones;
    int unsigned bit_index;
    bit read_pending;
    logic [WIDTH-1:0] value;

    done = 1'b0;
    errors = 0;
    checks = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wmask = '0;
    wdata = '0;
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
    for (row = 0; row < DEPTH; row++) begin
      expected[row] = read_back_door(row);
      ones += $countones(expected[row]);
    end
    if (DEPTH * WIDTH >= 1024 && (ones < DEPTH * WIDTH * 3 / 10 || ones > DEPTH * WIDTH * 7 / 10)) begin
      errors++;
      $error("%s power-up contents do not look random (%0d of %0d bits set)", PATH, ones,
             DEPTH * WIDTH);
    end

    for (int unsigned operation = 0; operation < OPERATIONS; operation++) begin
      en  = 1'b0;
      we  = 1'b0;
      row = $urandom_range(DEPTH - 1);
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: begin
          value = random_bits();
          case ($urandom_range(
              2
          ))
            0: wmask = '1;
            1: wmask = random_bits();
            default: wmask = random_bits() & random_bits();
          endcase
          en = 1'b1;
          we = 1'b1;
          addr = ADDR_W'(row);
          wdata = value;
          expected[row] = (expected[row] & ~wmask) | (value & wmask);
        end
        4, 5, 6: begin
          en   = 1'b1;
          addr = ADDR_W'(row);
        end
        7: begin
          value = random_bits();
          bd_write_row(PATH, row, bd_row_t'(value));
          expected[row] = value;
        end
        8: begin
          bit_index = (operation % 5 == 0) ? WIDTH - 1 : $urandom_range(WIDTH - 1);
          bd_flip(PATH, row, bit_index);
          expected[row][bit_index] = ~expected[row][bit_index];
        end
        default: begin
          compare("back door", row, read_back_door(row), expected[row]);
        end
      endcase
      read_pending = en && !we;
      read_row = row;
      @(negedge clk);

      // Read data arrives one cycle later and holds until the next read
      if (read_pending) begin
        last_read = expected[read_row];
        read_seen = 1'b1;
      end
      if (read_seen) compare("read", read_row, rdata, last_read);
    end

    en = 1'b0;
    we = 1'b0;
    for (row = 0; row < DEPTH; row++)
    compare("final back door", row, read_back_door(row), expected[row]);
    done = 1'b1;
  end

endmodule
