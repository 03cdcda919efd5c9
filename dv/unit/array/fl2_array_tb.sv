// Array controller test: initialisation, encoding, read timing, correction and reset
module fl2_array_tb;
  import fl2_pkg::*;
  import fl2_sram_backdoor_pkg::*;

  localparam string TAG_RAM = "fl2_array_tb.u_array_ctrl.u_tag_ram";
  localparam string DATA_RAM = "fl2_array_tb.u_array_ctrl.u_data_ram";
  localparam int unsigned DATA_ROWS = SETS_PER_BANK * NUM_WAYS;
  localparam int unsigned CYCLES = 20000;

  typedef logic [TAG_ROW_W-1:0] tag_code_row_t;
  typedef logic [DATA_ROW_W-1:0] data_code_row_t;

  logic clk;
  logic rst_n;

  fl2_array_if arr ();

  fl2_array_ctrl u_array_ctrl (
      .clk  (clk),
      .rst_n(rst_n),
      .arr  (arr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference Hsiao code, built from a sorted list rather than the RTL's search
  int unsigned tag_columns [$];
  int unsigned word_columns[$];

  function automatic void build_columns(int unsigned check_w, int unsigned data_w,
                                        ref int unsigned columns[$]);
    int unsigned candidates[$];
    for (int unsigned value = 0; value < (1 << check_w); value++) begin
      if ($countones(value) >= 3 && $countones(value) % 2 == 1) candidates.push_back(value);
    end
    candidates.sort() with ($countones(item) * (1 << 16) + item);
    for (int unsigned index = 0; index < data_w; index++) columns.push_back(candidates[index]);
  endfunction

  function automatic logic [TAG_CHECK_W-1:0] tag_check(tag_entry_t entry);
    logic [TAG_CHECK_W-1:0] check;
    check = '0;
    for (int unsigned index = 0; index < TAG_ENTRY_W; index++) begin
      if (entry[index]) check ^= TAG_CHECK_W'(tag_columns[index]);
    end
    return check;
  endfunction

  function automatic logic [WORD_CHECK_W-1:0] word_check(logic [WORD_W-1:0] word);
    logic [WORD_CHECK_W-1:0] check;
    check = '0;
    for (int unsigned index = 0; index < WORD_W; index++) begin
      if (word[index]) check ^= WORD_CHECK_W'(word_columns[index]);
    end
    return check;
  endfunction

  function automatic tag_code_row_t tag_code(tag_row_t row);
    tag_code_row_t code;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      code[way*TAG_CODE_W+:TAG_CODE_W] = {tag_check(row[way]), row[way]};
    end
    return code;
  endfunction

  // Reference state: intended contents plus the bits flipped since the last write
  tag_row_t tag_model[SETS_PER_BANK];
  int unsigned tag_flips[SETS_PER_BANK][NUM_WAYS];
  line_data_t data_model[DATA_ROWS];
  logic [WORDS_PER_LINE-1:0] data_known[DATA_ROWS];
  int unsigned data_flips[DATA_ROWS][WORDS_PER_LINE];

  int unsigned errors;
  longint unsigned checks;
  int unsigned tag_reads;
  int unsigned data_reads;
  int unsigned tag_corrections;
  int unsigned data_corrections;
  int unsigned uncorrectable;
  int unsigned resets;

  function automatic void check_equal(string what, logic [1023:0] actual, logic [1023:0] wanted);
    checks++;
    if (actual !== wanted) begin
      errors++;
      $error("%s: got %h, expected %h", what, actual, wanted);
    end
  endfunction

  function automatic tag_row_t random_tag_row();
    tag_row_t row;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      row[way] = tag_entry_t'({$urandom, $urandom});
    end
    return row;
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int unsigned chunk = 0; chunk < LINE_W / 32; chunk++) line[chunk*32+:32] = $urandom;
    return line;
  endfunction

  // Every tag row must hold invalid entries with correct check bits
  function automatic void check_tags_initialised();
    tag_row_t invalid;
    invalid = '0;
    for (int unsigned set = 0; set < SETS_PER_BANK; set++) begin
      check_equal($sformatf("tag row %0d after initialisation", set), bd_read_row(TAG_RAM, set),
                  1024'(tag_code(invalid)));
      tag_model[set] = invalid;
      for (int unsigned way = 0; way < NUM_WAYS; way++) tag_flips[set][way] = 0;
    end
  endfunction

  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    arr.tag_rd_en = 1'b0;
    arr.tag_wr_en = 1'b0;
    arr.data_en = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;

    // One set per cycle, then done
    for (int unsigned cycle = 0; cycle < SETS_PER_BANK; cycle++) begin
      checks++;
      if (arr.init_done !== 1'b0) begin
        errors++;
        $error("init_done after %0d of %0d cycles", cycle, SETS_PER_BANK);
      end
      @(negedge clk);
    end
    checks++;
    if (arr.init_done !== 1'b1) begin
      errors++;
      $error("init_done still low after %0d cycles", SETS_PER_BANK);
    end
    check_tags_initialised();
    resets++;
  endtask

  // Pending reads and what they must return
  typedef struct {
    bit valid;
    set_idx_t set;
    tag_row_t fixed;
    tag_row_t raw;
    way_mask_t single;
    way_mask_t double_error;
  } tag_expect_t;

  typedef struct {
    bit valid;
    int unsigned row;
    line_data_t data;
    logic [WORDS_PER_LINE-1:0] known;
    logic [WORDS_PER_LINE-1:0] single;
    logic [WORDS_PER_LINE-1:0] double_error;
  } data_expect_t;

  function automatic void check_tag_read(tag_expect_t wanted);
    tag_reads++;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      check_equal($sformatf("set %0d way %0d single flag", wanted.set, way),
                  1024'(arr.tag_rd_single[way]), 1024'(wanted.single[way]));
      check_equal($sformatf("set %0d way %0d double flag", wanted.set, way),
                  1024'(arr.tag_rd_double[way]), 1024'(wanted.double_error[way]));
      check_equal($sformatf("set %0d way %0d raw entry", wanted.set, way),
                  1024'(arr.tag_rd_raw[way]), 1024'(wanted.raw[way]));
      if (!wanted.double_error[way]) begin
        check_equal($sformatf("set %0d way %0d corrected entry", wanted.set, way),
                    1024'(arr.tag_rd_fixed[way]), 1024'(wanted.fixed[way]));
      end
    end
  endfunction

  function automatic void check_data_read(data_expect_t wanted);
    data_reads++;
    for (int unsigned word = 0; word < WORDS_PER_LINE; word++) begin
      if (!wanted.known[word]) continue;
      check_equal($sformatf("row %0d word %0d single flag", wanted.row, word),
                  1024'(arr.data_rd_single[word]), 1024'(wanted.single[word]));
      check_equal($sformatf("row %0d word %0d double flag", wanted.row, word),
                  1024'(arr.data_rd_double[word]), 1024'(wanted.double_error[word]));
      if (!wanted.double_error[word]) begin
        check_equal($sformatf("row %0d word %0d data", wanted.row, word),
                    1024'(arr.data_rdata[word*WORD_W+:WORD_W]),
                    1024'(wanted.data[word*WORD_W+:WORD_W]));
      end
    end
  endfunction

  // Flip one or two bits of a tag code word or a data word through the back door
  function automatic void inject_tag_error();
    int unsigned set;
    int unsigned way;
    int unsigned flips;
    int unsigned first;
    int unsigned second;

    set = $urandom_range(SETS_PER_BANK - 1);
    way = $urandom_range(NUM_WAYS - 1);
    if (tag_flips[set][way] != 0) return;
    flips = $urandom_range(1, 2);
    first = $urandom_range(TAG_CODE_W - 1);
    bd_flip(TAG_RAM, set, way * TAG_CODE_W + first);
    if (flips == 2) begin
      second = (first + $urandom_range(1, TAG_CODE_W - 1)) % TAG_CODE_W;
      bd_flip(TAG_RAM, set, way * TAG_CODE_W + second);
    end
    tag_flips[set][way] = flips;
  endfunction

  function automatic void inject_data_error();
    int unsigned row;
    int unsigned word;
    int unsigned flips;
    int unsigned first;
    int unsigned second;
    int unsigned code_w;

    row  = $urandom_range(DATA_ROWS - 1);
    word = $urandom_range(WORDS_PER_LINE - 1);
    if (!data_known[row][word] || data_flips[row][word] != 0) return;
    code_w = WORD_W + WORD_CHECK_W;
    flips  = $urandom_range(1, 2);
    first  = $urandom_range(code_w - 1);
    second = (first + $urandom_range(1, code_w - 1)) % code_w;
    for (int unsigned index = 0; index < flips; index++) begin
      int unsigned position;
      position = (index == 0) ? first : second;
      if (position < WORD_W) bd_flip(DATA_RAM, row, word * WORD_W + position);
      else bd_flip(DATA_RAM, row, LINE_W + word * WORD_CHECK_W + position - WORD_W);
    end
    data_flips[row][word] = flips;
  endfunction

  function automatic tag_row_t raw_tag_row(int unsigned set);
    tag_code_row_t code;
    tag_row_t raw;
    code = tag_code_row_t'(bd_read_row(TAG_RAM, set));
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      raw[way] = code[way*TAG_CODE_W+:TAG_ENTRY_W];
    end
    return raw;
  endfunction

  // Check the stored row against the reference encoding after a write
  function automatic void check_data_stored(int unsigned row);
    data_code_row_t code;
    code = data_code_row_t'(bd_read_row(DATA_RAM, row));
    for (int unsigned word = 0; word < WORDS_PER_LINE; word++) begin
      if (!data_known[row][word] || data_flips[row][word] != 0) continue;
      check_equal(
          $sformatf("stored row %0d word %0d", row, word), 1024'({
          code[LINE_W+word*WORD_CHECK_W+:WORD_CHECK_W], code[word*WORD_W+:WORD_W]}), 1024'({
          word_check(data_model[row][word*WORD_W+:WORD_W]), data_model[row][word*WORD_W+:WORD_W]}));
    end
  endfunction

  initial begin : run
    tag_expect_t tag_pending;
    data_expect_t data_issued;
    data_expect_t data_pending;
    int unsigned last_tag_write;
    int unsigned last_data_write;
    bit tag_written;
    bit data_written;

    tag_written = 1'b0;
    data_written = 1'b0;
    last_tag_write = 0;
    last_data_write = 0;
    build_columns(TAG_CHECK_W, TAG_ENTRY_W, tag_columns);
    build_columns(WORD_CHECK_W, WORD_W, word_columns);
    errors = 0;
    checks = 0;
    tag_reads = 0;
    data_reads = 0;
    tag_corrections = 0;
    data_corrections = 0;
    uncorrectable = 0;
    resets = 0;
    for (int unsigned row = 0; row < DATA_ROWS; row++) begin
      data_known[row] = '0;
      for (int unsigned word = 0; word < WORDS_PER_LINE; word++) data_flips[row][word] = 0;
    end
    arr.tag_rd_set = '0;
    arr.tag_wr_set = '0;
    arr.tag_wr_row = '0;
    arr.data_we = 1'b0;
    arr.data_row = '0;
    arr.data_word_mask = '0;
    arr.data_wdata = '0;
    @(negedge clk);
    apply_reset(3);
    tag_pending.valid  = 1'b0;
    data_issued.valid  = 1'b0;
    data_pending.valid = 1'b0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // Results of reads issued one and two edges ago
      if (tag_pending.valid) check_tag_read(tag_pending);
      if (data_pending.valid) check_data_read(data_pending);
      data_pending = data_issued;
      tag_pending.valid = 1'b0;
      data_issued.valid = 1'b0;
      if (tag_written) begin
        check_equal($sformatf("stored tag row %0d", last_tag_write), bd_read_row(
                    TAG_RAM, last_tag_write), 1024'(tag_code(tag_model[last_tag_write])));
      end
      if (data_written) check_data_stored(last_data_write);
      tag_written  = 1'b0;
      data_written = 1'b0;

      // Reset in mid-traffic now and then, which drops the reads in flight
      if (cycle % 5000 == 4999) begin
        apply_reset($urandom_range(1, 4));
        data_pending.valid = 1'b0;
        continue;
      end

      // Errors between edges
      if ($urandom_range(15) == 0) inject_tag_error();
      if ($urandom_range(15) == 0) inject_data_error();

      // Tag port traffic
      arr.tag_rd_en  = $urandom_range(3) != 0;
      arr.tag_wr_en  = $urandom_range(3) == 0;
      arr.tag_rd_set = set_idx_t'($urandom_range(SETS_PER_BANK - 1));
      arr.tag_wr_set = set_idx_t'($urandom_range(SETS_PER_BANK - 1));
      if (arr.tag_rd_en && arr.tag_wr_en && arr.tag_rd_set == arr.tag_wr_set) arr.tag_wr_en = 1'b0;
      if (arr.tag_rd_en) begin
        tag_pending.valid = 1'b1;
        tag_pending.set   = arr.tag_rd_set;
        tag_pending.fixed = tag_model[arr.tag_rd_set];
        tag_pending.raw   = raw_tag_row(32'(arr.tag_rd_set));
        for (int unsigned way = 0; way < NUM_WAYS; way++) begin
          tag_pending.single[way] = tag_flips[arr.tag_rd_set][way] == 1;
          tag_pending.double_error[way] = tag_flips[arr.tag_rd_set][way] == 2;
        end
        tag_corrections += $countones(tag_pending.single);
        uncorrectable += $countones(tag_pending.double_error);
      end
      if (arr.tag_wr_en) begin
        arr.tag_wr_row = random_tag_row();
        tag_model[arr.tag_wr_set] = arr.tag_wr_row;
        for (int unsigned way = 0; way < NUM_WAYS; way++) tag_flips[arr.tag_wr_set][way] = 0;
        tag_written = 1'b1;
        last_tag_write = 32'(arr.tag_wr_set);
      end

      // Data port traffic, mostly to a few rows so reads find written words
      arr.data_en = $urandom_range(3) != 0;
      arr.data_we = $urandom_range(2) == 0;
      arr.data_row =
          ROW_W'($urandom_range(3) == 0 ? $urandom_range(DATA_ROWS - 1) : $urandom_range(15));
      if (arr.data_en && arr.data_we) begin
        int unsigned row;
        row = 32'(arr.data_row);
        arr.data_wdata = random_line();
        arr.data_word_mask = ($urandom_range(1) == 0) ? '1 : WORDS_PER_LINE'($urandom);
        for (int unsigned word = 0; word < WORDS_PER_LINE; word++) begin
          if (arr.data_word_mask[word]) begin
            data_model[row][word*WORD_W+:WORD_W] = arr.data_wdata[word*WORD_W+:WORD_W];
            data_known[row][word] = 1'b1;
            data_flips[row][word] = 0;
          end
        end
        data_written = 1'b1;
        last_data_write = row;
      end else if (arr.data_en) begin
        int unsigned row;
        row = 32'(arr.data_row);
        data_issued.valid = 1'b1;
        data_issued.row = row;
        data_issued.data = data_model[row];
        data_issued.known = data_known[row];
        for (int unsigned word = 0; word < WORDS_PER_LINE; word++) begin
          data_issued.single[word] = data_flips[row][word] == 1;
          data_issued.double_error[word] = data_flips[row][word] == 2;
        end
        data_corrections += $countones(data_issued.single & data_issued.known);
        uncorrectable += $countones(data_issued.double_error & data_issued.known);
      end
      @(negedge clk);
    end

    $display("array: %0d tag reads, %0d data reads, %0d corrected tag entries, %0d corrected words",
             tag_reads, data_reads, tag_corrections, data_corrections);
    $display("array: %0d uncorrectable reads, %0d resets, %0d checks, %0d errors", uncorrectable,
             resets, checks, errors);
    if (tag_reads == 0 || data_reads == 0 || tag_corrections == 0 || data_corrections == 0 ||
        uncorrectable == 0) begin
      $fatal(1, "array: a class of access was never exercised");
    end
    if (errors != 0) $fatal(1, "array: FAIL");
    $display("array: PASS");
    $finish;
  end

endmodule
