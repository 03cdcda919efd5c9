// Checker self-test: corrupt the L2 through the back door and require the checks to notice

  function automatic logic [TAG_CHECK_W-1:0] tag_check_bits(logic [TAG_ENTRY_W-1:0] bits);
    logic [TAG_CHECK_W-1:0] check;
    check = '0;
    for (int i = 0; i < TAG_ENTRY_W; i++) if (bits[i]) check ^= tag_columns[i];
    return check;
  endfunction

  function automatic logic [WORD_CHECK_W-1:0] data_check_bits(logic [WORD_W-1:0] word);
    logic [WORD_CHECK_W-1:0] check;
    check = '0;
    for (int i = 0; i < WORD_W; i++) if (word[i]) check ^= data_columns[i];
    return check;
  endfunction

  // Both writes keep the code words consistent, so the block sees clean data
  function automatic void write_tag_entry(addr_t addr, int way, tag_entry_t entry);
    fl2_sram_backdoor_pkg::bd_row_t row;
    string path;
    path = tag_ram_path(int'(addr_bank(addr)));
    row = fl2_sram_backdoor_pkg::bd_read_row(path, int'(addr_set(addr)));
    row[way*TAG_CODE_W+:TAG_CODE_W] = {tag_check_bits(TAG_ENTRY_W'(entry)), TAG_ENTRY_W'(entry)};
    fl2_sram_backdoor_pkg::bd_write_row(path, int'(addr_set(addr)), row);
  endfunction

  function automatic void corrupt_data_word(addr_t addr, int way);
    fl2_sram_backdoor_pkg::bd_row_t row;
    string path;
    int unsigned index;
    logic [WORD_W-1:0] word;
    path = data_ram_path(int'(addr_bank(addr)));
    index = int'(addr_set(addr)) * NUM_WAYS + way;
    row = fl2_sram_backdoor_pkg::bd_read_row(path, index);
    word = row[WORD_W-1:0] ^ 64'h0000_00FF_0000_00FF;
    row[WORD_W-1:0] = word;
    row[LINE_W+:WORD_CHECK_W] = data_check_bits(word);
    fl2_sram_backdoor_pkg::bd_write_row(path, index, row);
  endfunction

  task automatic run_selftest(input string name, output bit found);
    addr_t held;
    addr_t clean;
    line_data_t data;
    tag_entry_t entry;
    int way;
    int unsigned start_errors;
    int unsigned errors_before;
    bit inclusion_seen;
    bit data_seen;
    bit setup_ok;

    found = name == "tb_selftest";
    if (!found) return;
    end_flush = 1'b0;
    held = make_addr(0, 7, 32'h55);
    clean = make_addr(NUM_BANKS - 1, 8, 32'h66);
    start_errors = tb_errors;
    setup_ok = 1'b1;
    $display("self-test: the errors below are expected");

    // A holder bit cleared under a line that core 0 holds
    l1_load(0, held, data);
    wait_quiet();
    @(negedge clk);
    if (!l2_lookup(held, entry, way)) setup_ok = 1'b0;
    errors_before = tb_errors;
    entry.holders[0] = 1'b0;
    if (setup_ok) write_tag_entry(held, way, entry);
    wait_cycles(2);
    inclusion_seen = tb_errors > errors_before;

    // An L2 copy that changed without any write
    l1_load(1, clean, data);
    l1_drop(1, clean);
    wait_quiet();
    @(negedge clk);
    if (!l2_lookup(clean, entry, way)) setup_ok = 1'b0;
    else corrupt_data_word(clean, way);
    errors_before = tb_errors;
    l1_load(2 % NUM_CORES, clean, data);
    data_seen = tb_errors > errors_before;

    $display("self-test: inclusion check %0s, data check %0s", inclusion_seen ? "fired" : "silent",
             data_seen ? "fired" : "silent");
    tb_errors = start_errors;
    tb_check(setup_ok, "self-test: a loaded line was not valid in the L2");
    tb_check(inclusion_seen, "self-test: the inclusion check missed a cleared holder bit");
    tb_check(data_seen, "self-test: the data check missed a corrupted L2 copy");
  endtask
