// Array error tests, included in fl2_tb after the directed tests

  // Tag entry fields, counted from the least significant bit of the code word
  localparam int unsigned ECC_OWNER_LSB = 0;
  localparam int unsigned ECC_OWNER_VALID_BIT = CORE_W;
  localparam int unsigned ECC_HOLDERS_LSB = CORE_W + 1;
  localparam int unsigned ECC_DIRTY_BIT = ECC_HOLDERS_LSB + NUM_CORES;
  localparam int unsigned ECC_VALID_BIT = ECC_DIRTY_BIT + 1;
  localparam int unsigned ECC_TAG_LSB = ECC_VALID_BIT + 1;
  localparam int unsigned ECC_WORD_CODE_W = WORD_W + WORD_CHECK_W;

  typedef enum int {
    ECC_TAG,
    ECC_VALID,
    ECC_DIRTY,
    ECC_HOLDERS,
    ECC_OWNER_VALID,
    ECC_OWNER,
    ECC_CHECK
  } ecc_field_e;

  localparam int unsigned ECC_FIELDS = 7;

  typedef enum int {
    ECC_CLEAN,
    ECC_SINGLE,
    ECC_DOUBLE
  } ecc_class_e;

  // Hsiao columns, built from the rule in the specification
  logic [TAG_CHECK_W-1:0] ecc_tag_columns[TAG_ENTRY_W];
  logic [WORD_CHECK_W-1:0] ecc_word_columns[WORD_W];

  function automatic int unsigned ecc_column(int unsigned width, int unsigned index);
    int unsigned count;
    count = 0;
    for (int weight = 3; weight <= int'(width); weight += 2) begin
      for (int unsigned value = 0; value < (1 << width); value++) begin
        if ($countones(value) != weight) continue;
        if (count == index) return value;
        count++;
      end
    end
    return 0;
  endfunction

  function automatic logic [TAG_CHECK_W-1:0] ecc_tag_check(logic [TAG_ENTRY_W-1:0] entry);
    logic [TAG_CHECK_W-1:0] check;
    check = '0;
    for (int i = 0; i < TAG_ENTRY_W; i++) if (entry[i]) check ^= ecc_tag_columns[i];
    return check;
  endfunction

  function automatic logic [WORD_CHECK_W-1:0] ecc_word_check(logic [WORD_W-1:0] word);
    logic [WORD_CHECK_W-1:0] check;
    check = '0;
    for (int i = 0; i < WORD_W; i++) if (word[i]) check ^= ecc_word_columns[i];
    return check;
  endfunction

  function automatic logic [TAG_CHECK_W-1:0] ecc_tag_syndrome(logic [TAG_CODE_W-1:0] code);
    return ecc_tag_check(code[TAG_ENTRY_W-1:0]) ^ code[TAG_CODE_W-1:TAG_ENTRY_W];
  endfunction

  function automatic logic [WORD_CHECK_W-1:0] ecc_word_syndrome(
      fl2_sram_backdoor_pkg::bd_row_t row, int unsigned word);
    return ecc_word_check(row[WORD_W*word+:WORD_W]) ^
        row[LINE_W+WORD_CHECK_W*word+:WORD_CHECK_W];
  endfunction

  function automatic ecc_class_e ecc_tag_class(logic [TAG_CHECK_W-1:0] syndrome);
    if (syndrome == '0) return ECC_CLEAN;
    if ($countones(syndrome) == 1) return ECC_SINGLE;
    foreach (ecc_tag_columns[i]) if (ecc_tag_columns[i] == syndrome) return ECC_SINGLE;
    return ECC_DOUBLE;
  endfunction

  function automatic ecc_class_e ecc_word_class(logic [WORD_CHECK_W-1:0] syndrome);
    if (syndrome == '0) return ECC_CLEAN;
    if ($countones(syndrome) == 1) return ECC_SINGLE;
    foreach (ecc_word_columns[i]) if (ecc_word_columns[i] == syndrome) return ECC_SINGLE;
    return ECC_DOUBLE;
  endfunction

  function automatic void ecc_expect_check(logic [WORD_W-1:0] word,
                                           logic [WORD_CHECK_W-1:0] expected);
    tb_check(ecc_word_check(word) == expected, $sformatf(
             "testbench encoder gives check bits %02h for word %016h, %02h expected",
             ecc_word_check(word), word, expected));
  endfunction

  // Columns and the worked examples of the specification, so a wrong encoder in the
  // testbench cannot hide a wrong one in the design
  function automatic void ecc_start();
    foreach (ecc_tag_columns[i]) ecc_tag_columns[i] = TAG_CHECK_W'(ecc_column(TAG_CHECK_W, i));
    foreach (ecc_word_columns[i]) ecc_word_columns[i] = WORD_CHECK_W'(ecc_column(WORD_CHECK_W, i));
    ecc_expect_check(64'h0000_0000_0000_0001, 8'h07);
    ecc_expect_check(64'h8000_0000_0000_0000, 8'h57);
    ecc_expect_check(64'hFFFF_FFFF_FFFF_FFFF, 8'hD8);
    ecc_expect_check(64'h0123_4567_89AB_CDEF, 8'h42);
    if (NUM_CORES == 4 && TAG_CHECK_W == 7) begin
      tb_check(ecc_tag_check(TAG_ENTRY_W'(32'h557_9BAE)) == TAG_CHECK_W'(7'h04), $sformatf(
               "testbench encoder gives check bits %02h for tag entry 557_9BAE, 04 expected",
               ecc_tag_check(TAG_ENTRY_W'(32'h557_9BAE))));
    end
  endfunction

  // Fields of a tag entry
  function automatic string ecc_field_name(ecc_field_e field);
    case (field)
      ECC_TAG: return "tag";
      ECC_VALID: return "valid";
      ECC_DIRTY: return "dirty";
      ECC_HOLDERS: return "holders";
      ECC_OWNER_VALID: return "owner_valid";
      ECC_OWNER: return "owner";
      default: return "check";
    endcase
  endfunction

  function automatic int unsigned ecc_field_width(ecc_field_e field);
    case (field)
      ECC_TAG: return TAG_W;
      ECC_HOLDERS: return NUM_CORES;
      ECC_OWNER: return CORE_W;
      ECC_CHECK: return TAG_CHECK_W;
      default: return 1;
    endcase
  endfunction

  // Bit of the code word that holds bit index of the field
  function automatic int unsigned ecc_field_bit(ecc_field_e field, int unsigned index);
    index = index % ecc_field_width(field);
    case (field)
      ECC_TAG: return ECC_TAG_LSB + index;
      ECC_VALID: return ECC_VALID_BIT;
      ECC_DIRTY: return ECC_DIRTY_BIT;
      ECC_HOLDERS: return ECC_HOLDERS_LSB + index;
      ECC_OWNER_VALID: return ECC_OWNER_VALID_BIT;
      ECC_OWNER: return ECC_OWNER_LSB + index;
      default: return TAG_ENTRY_W + index;
    endcase
  endfunction

  function automatic string ecc_bit_name(int unsigned code_bit);
    if (code_bit >= TAG_ENTRY_W) return $sformatf("check[%0d]", code_bit - TAG_ENTRY_W);
    if (code_bit >= ECC_TAG_LSB) return $sformatf("tag[%0d]", code_bit - ECC_TAG_LSB);
    if (code_bit == ECC_VALID_BIT) return "valid";
    if (code_bit == ECC_DIRTY_BIT) return "dirty";
    if (code_bit >= ECC_HOLDERS_LSB) return $sformatf("holders[%0d]", code_bit - ECC_HOLDERS_LSB);
    if (code_bit == ECC_OWNER_VALID_BIT) return "owner_valid";
    return $sformatf("owner[%0d]", code_bit);
  endfunction

  // Back door. Writes go between clock edges, so callers wait for a falling edge first.
  function automatic string ecc_data_path(int unsigned bank);
    return $sformatf("fl2_tb.u_dut.gen_bank[%0d].u_bank.u_array_ctrl.u_data_ram", bank);
  endfunction

  function automatic int unsigned ecc_data_row(addr_t addr, int way);
    return int'(addr_set(addr)) * NUM_WAYS + way;
  endfunction

  function automatic fl2_sram_backdoor_pkg::bd_row_t ecc_read_data(addr_t addr, int way);
    return fl2_sram_backdoor_pkg::bd_read_row(ecc_data_path(int'(addr_bank(addr))),
                                              ecc_data_row(addr, way));
  endfunction

  function automatic fl2_sram_backdoor_pkg::bd_row_t ecc_read_tags(addr_t addr);
    return fl2_sram_backdoor_pkg::bd_read_row(tag_ram_path(int'(addr_bank(addr))),
                                              int'(addr_set(addr)));
  endfunction

  function automatic logic [TAG_CODE_W-1:0] ecc_tag_code(addr_t addr, int way);
    fl2_sram_backdoor_pkg::bd_row_t row;
    row = ecc_read_tags(addr);
    return row[way*TAG_CODE_W+:TAG_CODE_W];
  endfunction

  function automatic void ecc_flip_tag(addr_t addr, int way, int unsigned code_bit);
    fl2_sram_backdoor_pkg::bd_flip(tag_ram_path(int'(addr_bank(addr))), int'(addr_set(addr)),
                                   way * TAG_CODE_W + code_bit);
  endfunction

  // Bit 0 to 63 of a word is data, 64 to 71 its check byte
  function automatic void ecc_flip_data(addr_t addr, int way, int unsigned word,
                                        int unsigned code_bit);
    int unsigned index;
    if (code_bit < WORD_W) index = WORD_W * word + code_bit;
    else index = LINE_W + WORD_CHECK_W * word + (code_bit - WORD_W);
    fl2_sram_backdoor_pkg::bd_flip(ecc_data_path(int'(addr_bank(addr))), ecc_data_row(addr, way),
                                   index);
  endfunction

  // Way of a resident line, with the dirty state the setup meant to give it
  function automatic int ecc_resident(addr_t addr, bit dirty, string what);
    tag_entry_t entry;
    int way;
    if (!l2_lookup(addr, entry, way)) begin
      tb_error($sformatf("setup: %s line %08h is not valid in the L2", what, addr));
      return -1;
    end
    if (entry.dirty != dirty) begin
      tb_error($sformatf("setup: %s line %08h is %0s in the L2, %0s expected", what, addr,
                         entry.dirty ? "dirty" : "clean", dirty ? "dirty" : "clean"));
    end
    return way;
  endfunction

  // Request that must end OKAY with the latest value of its line. The L1 model compares
  // every beat with the shadow memory as it arrives.
  task automatic ecc_expect_okay(input fl2_tb_req req, input string what);
    directed_wait(req, 10000, what);
    if (req.error) tb_error($sformatf("%s: answered SLVERR", what));
  endtask

  task automatic ecc_load(input int core, input addr_t addr, input string what);
    ecc_expect_okay(l1_request(core, REQ_LOAD, addr),
                    $sformatf("%s: core %0d ReadShared %08h", what, core, addr));
  endtask

  task automatic ecc_read_nosnoop(input int core, input addr_t addr, input logic [7:0] len,
                                  input logic [2:0] size, input string what);
    fl2_tb_req req;
    req = l1_request(core, REQ_READ_NOSNOOP, addr);
    req.len = len;
    req.size = size;
    req.burst = BURST_INCR;
    ecc_expect_okay(req, $sformatf("%s: core %0d ReadNoSnoop %08h len %0d size %0d", what, core,
                                   addr, len, size));
  endtask

  // Distinct random values from 0 to count - 1
  function automatic void ecc_pick(int unsigned count, int unsigned picks,
                                   ref int unsigned chosen[$]);
    int unsigned order[$];
    int unsigned index;
    for (int unsigned i = 0; i < count; i++) order.push_back(i);
    chosen.delete();
    for (int unsigned i = 0; i < picks && order.size() > 0; i++) begin
      index = random_range(0, order.size() - 1);
      chosen.push_back(order[index]);
      order.delete(index);
    end
  endfunction

  `include "test_ecc_single_data.svh"
  `include "test_ecc_single_tag.svh"
  `include "test_stuck_tag_bit.svh"
  `include "test_tag_double_dirty.svh"
  `include "test_ecc_double_clean_data.svh"

  task automatic run_ecc(input string name, output bit found);
    found = 1'b1;
    case (name)
      "test_ecc_single_data": test_ecc_single_data();
      "test_ecc_single_tag": test_ecc_single_tag();
      "test_stuck_tag_bit": test_stuck_tag_bit();
      "test_tag_double_dirty": test_tag_double_dirty();
      "test_ecc_double_clean_data": test_ecc_double_clean_data();
      default: found = 1'b0;
    endcase
  endtask
