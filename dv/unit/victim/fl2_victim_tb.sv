// Write-back buffer test: AW order of request and walker entries, and the W strobes of
// entries whose copy failed
module fl2_victim_tb;
  import fl2_pkg::*;
  import fl2_bank_pkg::*;

  localparam int unsigned MAX_CYCLES = 20000;
  localparam int unsigned REQUEST_ENTRIES = WB_ENTRIES - 2;
  localparam int unsigned WALKER_ENTRIES = 2;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Design under test
  wb_alloc_t alloc;
  logic [WB_COUNT_W-1:0] free_count;
  wb_idx_t free_idx;
  logic query_hit;
  wb_idx_t query_idx;
  line_addr_t failed_query_line;
  logic failed_query_hit;
  logic line_write;
  wb_idx_t line_write_entry;
  line_data_t line_write_data;
  line_strb_t line_write_good;
  logic line_write_merge;
  logic line_write_failed;
  wb_beat_write_t beat_write;
  line_data_t entry_line;
  logic [WB_ENTRIES-1:0] copied;
  logic [WB_ENTRIES-1:0] seal;
  logic [WB_ENTRIES-1:0] seal_dirty;
  logic [WB_ENTRIES-1:0] freed;
  logic b_notify;
  mshr_idx_t b_notify_mshr;
  logic write_error_event;
  logic lost_valid;
  line_addr_t lost_line;
  logic [WB_ENTRIES-1:0] work;
  logic aw_valid;
  logic aw_ready;
  wb_idx_t aw_id;
  line_addr_t aw_line;
  logic aw_work;
  logic w_valid;
  beat_data_t w_data;
  logic [BEAT_BYTES-1:0] w_strb;
  logic w_last;
  logic b_valid;
  wb_idx_t b_id;

  fl2_victim u_victim (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc),
      .free_count(free_count),
      .free_idx(free_idx),
      .query_line('0),
      .query_hit(query_hit),
      .query_idx(query_idx),
      .failed_query_line(failed_query_line),
      .failed_query_hit(failed_query_hit),
      .line_write(line_write),
      .line_write_entry(line_write_entry),
      .line_write_data(line_write_data),
      .line_write_good(line_write_good),
      .line_write_merge(line_write_merge),
      .line_write_failed(line_write_failed),
      .beat_write(beat_write),
      .merge_read(1'b0),
      .merge_entry('0),
      .entry_line(entry_line),
      .copied(copied),
      .seal(seal),
      .seal_dirty(seal_dirty),
      .freed(freed),
      .b_notify(b_notify),
      .b_notify_mshr(b_notify_mshr),
      .write_error_event(write_error_event),
      .lost_valid(lost_valid),
      .lost_line(lost_line),
      .work(work),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw_id(aw_id),
      .aw_line(aw_line),
      .aw_work(aw_work),
      .w_valid(w_valid),
      .w_ready(1'b1),
      .w_data(w_data),
      .w_strb(w_strb),
      .w_last(w_last),
      .b_valid(b_valid),
      .b_id(b_id),
      .b_resp(RESP_OKAY)
  );

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // AWs as they leave, and the entries that still owe a B
  bit sent_work[$];
  wb_idx_t sent_entry[$];
  wb_idx_t owed_b[$];
  string four_pass_order;

  always @(posedge clk) begin
    if (rst_n && aw_valid && aw_ready) begin
      sent_work.push_back(aw_work);
      sent_entry.push_back(aw_id);
      owed_b.push_back(aw_id);
      w_order.push_back(aw_id);
    end
  end

  // W beats of every entry as sent, and the lines reported lost
  wb_idx_t w_order[$];
  int unsigned w_beat;
  line_data_t sent_data[WB_ENTRIES];
  line_strb_t sent_strb[WB_ENTRIES];
  bit sent_whole[WB_ENTRIES];
  line_addr_t lost_lines[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      w_beat <= 0;
    end else begin
      if (w_valid) begin
        if (w_order.size() == 0) begin
          expect_true(1'b0, "W beat without an AW");
        end else begin
          sent_data[w_order[0]][w_beat*BEAT_W+:BEAT_W] = w_data;
          sent_strb[w_order[0]][w_beat*BEAT_BYTES+:BEAT_BYTES] = w_strb;
          expect_true(w_last == (w_beat == BEATS_PER_LINE - 1), "W last on the wrong beat");
          if (w_last) begin
            sent_whole[w_order[0]] = 1'b1;
            void'(w_order.pop_front());
            w_beat <= 0;
          end else begin
            w_beat <= w_beat + 1;
          end
        end
      end
      if (lost_valid) lost_lines.push_back(lost_line);
    end
  end

  // Entries are filled and then sealed separately, so the test decides when each one waits
  task automatic fill_entry(line_addr_t line, bit walker, output wb_idx_t entry);
    copy_entry(line, walker, 1'b1, '1, 1'b0, {LINE_W / 32{32'(line)}}, entry);
  endtask

  // Allocation and the L2 copy, good except where `good` is low
  task automatic copy_entry(line_addr_t line, bit walker, bit dirty, line_strb_t good,
                            bit failed, line_data_t data, output wb_idx_t entry);
    @(negedge clk);
    entry = free_idx;
    alloc = '{valid: 1'b1, line: line, dirty: dirty, sealed: 1'b0, notify: 1'b0, mshr: '0};
    work[entry] = walker;
    @(negedge clk);
    alloc = '0;
    line_write = 1'b1;
    line_write_entry = entry;
    line_write_data = data;
    line_write_good = good;
    line_write_merge = 1'b0;
    line_write_failed = failed;
    @(negedge clk);
    line_write = 1'b0;
    line_write_good = '1;
    line_write_failed = 1'b0;
  endtask

  // A merged write, whose merged line the pipeline delivers whole
  task automatic merge_entry(wb_idx_t entry, line_data_t data, line_strb_t strb);
    @(negedge clk);
    line_write = 1'b1;
    line_write_entry = entry;
    line_write_data = data;
    line_write_good = strb;
    line_write_merge = 1'b1;
    @(negedge clk);
    line_write = 1'b0;
    line_write_good = '1;
    line_write_merge = 1'b0;
  endtask

  // A snoop data beat
  task automatic snoop_beat(wb_idx_t entry, int unsigned beat, beat_data_t data);
    @(negedge clk);
    beat_write = '{valid: 1'b1, entry: entry, beat: beat_idx_t'(beat), data: data};
    @(negedge clk);
    beat_write = '0;
  endtask

  task automatic seal_entries(logic [WB_ENTRIES-1:0] entries);
    @(negedge clk);
    seal = entries;
    seal_dirty = entries;
    @(negedge clk);
    seal = '0;
    seal_dirty = '0;
  endtask

  // B for every AW sent, then wait for the entries to free
  task automatic finish_writes();
    int unsigned start;
    start = cycle;
    while (owed_b.size() != 0 || w_valid) begin
      @(negedge clk);
      b_valid = 1'b0;
      if (owed_b.size() != 0 && !w_valid) begin
        b_valid = 1'b1;
        b_id = owed_b.pop_front();
      end
      if (cycle - start > 1000) begin
        expect_true(1'b0, "writes did not finish");
        break;
      end
    end
    @(negedge clk);
    b_valid = 1'b0;
    repeat (4) @(negedge clk);
    expect_true(free_count == WB_COUNT_W'(WB_ENTRIES), "entries left after every B");
    for (int e = 0; e < WB_ENTRIES; e++) work[e] = 1'b0;
  endtask

  // The priority rule as the specification gives it, for entries that all wait from the start
  function automatic void expected_order(int unsigned requests, int unsigned walkers,
                                         int unsigned passes, ref bit order[$]);
    while (requests + walkers > 0) begin
      if (walkers > 0 && (requests == 0 || passes == WORK_AW_PASSES)) begin
        order.push_back(1'b1);
        walkers--;
        passes = 0;
      end else begin
        order.push_back(1'b0);
        requests--;
        if (walkers > 0) passes++;
      end
    end
  endfunction

  function automatic string kinds(bit order[$]);
    string text;
    text = "";
    foreach (order[i]) text = {text, order[i] ? "W" : "R"};
    return text;
  endfunction

  // Request entries pass a waiting walker entry four at a time
  task automatic test_four_passes();
    wb_idx_t entry;
    logic [WB_ENTRIES-1:0] first;
    logic [WB_ENTRIES-1:0] rest;
    bit expected[$];
    first = '0;
    rest = '0;
    aw_ready = 1'b0;
    sent_work.delete();
    sent_entry.delete();
    for (int i = 0; i < REQUEST_ENTRIES; i++) begin
      fill_entry(line_addr_t'(32'h100 + i), 1'b0, entry);
      if (i == 0) first[entry] = 1'b1;
      else rest[entry] = 1'b1;
    end
    for (int i = 0; i < WALKER_ENTRIES; i++) begin
      fill_entry(line_addr_t'(32'h200 + i), 1'b1, entry);
      rest[entry] = 1'b1;
    end

    // One request entry takes the output register before the others wait
    seal_entries(first);
    repeat (2) @(negedge clk);
    seal_entries(rest);
    repeat (2) @(negedge clk);
    aw_ready = 1'b1;
    while (sent_work.size() < WB_ENTRIES && cycle < MAX_CYCLES) @(negedge clk);

    expected.push_back(1'b0);
    expected_order(REQUEST_ENTRIES - 1, WALKER_ENTRIES, 0, expected);
    expect_true(kinds(sent_work) == kinds(expected), $sformatf(
                "AW order %s, expected %s", kinds(sent_work), kinds(expected)));
    four_pass_order = kinds(sent_work);
    finish_writes();
  endtask

  // A walker AW already in the output register stays ahead of a later request entry
  task automatic test_register_kept();
    wb_idx_t walker;
    wb_idx_t request;
    aw_ready = 1'b0;
    sent_work.delete();
    sent_entry.delete();
    fill_entry(line_addr_t'(32'h300), 1'b1, walker);
    fill_entry(line_addr_t'(32'h301), 1'b0, request);
    seal_entries(WB_ENTRIES'(1) << walker);
    repeat (2) @(negedge clk);
    expect_true(aw_valid && aw_work && aw_id == walker, "walker AW not offered on its own");
    seal_entries(WB_ENTRIES'(1) << request);
    repeat (2) @(negedge clk);
    aw_ready = 1'b1;
    while (sent_work.size() < 2 && cycle < MAX_CYCLES) @(negedge clk);
    expect_true(sent_entry.size() == 2 && sent_entry[0] == walker && sent_entry[1] == request,
                "a request entry sealed later overtook the walker AW in the output register");
    finish_writes();
  endtask

  function automatic line_strb_t word_strobes(int unsigned word);
    return line_strb_t'(8'hFF) << (8 * word);
  endfunction

  function automatic line_data_t pattern(int unsigned seed);
    line_data_t value;
    for (int unsigned w = 0; w < LINE_W / 32; w++) value[32*w+:32] = $urandom(seed + w);
    return value;
  endfunction

  function automatic line_data_t overlay(line_data_t base, line_data_t data, line_strb_t strb);
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      if (strb[b]) base[8*b+:8] = data[8*b+:8];
    end
    return base;
  endfunction

  // Entries whose copy lacks a word. A clean line's entry is written with the strobes of
  // the bytes it holds. An L2-dirty line's entry is written only once merged writes or
  // snoop data have covered every byte it lacks, and is otherwise dropped and reported lost
  // without a write.
  typedef struct {
    string what;
    bit l2_dirty;
    int unsigned failed_word;
    int unsigned merge_count;
    line_strb_t merges[2];
    int beat;
    bit written;
    line_strb_t strobes;
  } strobe_case_t;

  string strobe_summary;

  function automatic strobe_case_t strobe_case(string what, bit l2_dirty, int unsigned failed_word,
                                               int unsigned merge_count, line_strb_t first,
                                               line_strb_t second, int beat, bit written,
                                               line_strb_t strobes);
    strobe_case_t one;
    one.what = what;
    one.l2_dirty = l2_dirty;
    one.failed_word = failed_word;
    one.merge_count = merge_count;
    one.merges[0] = first;
    one.merges[1] = second;
    one.beat = beat;
    one.written = written;
    one.strobes = strobes;
    return one;
  endfunction

  function automatic bit reported_lost(line_addr_t line);
    foreach (lost_lines[index]) if (lost_lines[index] == line) return 1'b1;
    return 1'b0;
  endfunction

  task automatic test_strobes();
    strobe_case_t cases[$];
    wb_idx_t entries[$];
    line_data_t expected[$];
    line_addr_t lines[$];
    logic [WB_ENTRIES-1:0] all;
    wb_idx_t entry;
    line_data_t value;
    line_data_t data;
    line_strb_t first;
    line_strb_t second;
    int unsigned lost_before;

    first = line_strb_t'(8'h18) << 48;
    cases.push_back(strobe_case("clean, bytes 3 and 4 of the failed word", 1'b0, 6, 1, first, '0,
                                -1, 1'b1, ~word_strobes(6) | first));
    first = line_strb_t'(8'h03);
    second = word_strobes(7);
    cases.push_back(strobe_case("clean, two merges", 1'b0, 0, 2, first, second, -1, 1'b1,
                                ~word_strobes(0) | first | second));
    cases.push_back(strobe_case("clean, whole line", 1'b0, 3, 1, '1, '0, -1, 1'b1, '1));
    cases.push_back(strobe_case("L2-dirty, other words", 1'b1, 6, 1,
                                word_strobes(2) | word_strobes(3), '0, -1, 1'b0, '0));
    cases.push_back(strobe_case("L2-dirty, the failed word in two merges", 1'b1, 1, 2,
                                line_strb_t'(8'h0F) << 8, line_strb_t'(8'hF0) << 8, -1, 1'b1,
                                '1));
    cases.push_back(strobe_case("L2-dirty, snoop beat over the failed word", 1'b1, 5, 0, '0, '0,
                                2, 1'b1, '1));

    aw_ready = 1'b1;
    lost_before = lost_lines.size();
    all = '0;
    foreach (cases[c]) begin
      lines.push_back(line_addr_t'(32'h500 + c));
      value = pattern(100 * c);
      copy_entry(lines[c], 1'b0, cases[c].l2_dirty, ~word_strobes(cases[c].failed_word),
                 cases[c].l2_dirty, value, entry);
      for (int unsigned m = 0; m < cases[c].merge_count; m++) begin
        data = pattern(100 * c + 10 * (m + 1));
        value = overlay(value, data, cases[c].merges[m]);
        merge_entry(entry, value, cases[c].merges[m]);
      end
      if (cases[c].beat >= 0) begin
        data = pattern(100 * c + 99);
        value[cases[c].beat*BEAT_W+:BEAT_W] = data[BEAT_W-1:0];
        snoop_beat(entry, cases[c].beat, data[BEAT_W-1:0]);
      end
      @(negedge clk);
      failed_query_line = lines[c];
      #1;
      expect_true(failed_query_hit == (cases[c].l2_dirty && !cases[c].written), $sformatf(
                  "%s: failed lookup %0b", cases[c].what, failed_query_hit));
      entries.push_back(entry);
      expected.push_back(value);
      sent_whole[entry] = 1'b0;
      all[entry] = 1'b1;
    end
    failed_query_line = '0;

    seal_entries(all);
    repeat (40) @(negedge clk);
    finish_writes();

    foreach (cases[c]) begin
      entry = entries[c];
      if (cases[c].written) begin
        expect_true(sent_whole[entry], $sformatf("%s: line not written", cases[c].what));
        expect_true(sent_strb[entry] == cases[c].strobes, $sformatf(
                    "%s: strobes %h, expected %h", cases[c].what, sent_strb[entry],
                    cases[c].strobes));
        expect_true((sent_data[entry] & strobe_mask(cases[c].strobes))
                    == (expected[c] & strobe_mask(cases[c].strobes)), $sformatf(
                    "%s: written bytes differ", cases[c].what));
        expect_true(!reported_lost(lines[c]), $sformatf("%s: line reported lost",
                                                        cases[c].what));
      end else begin
        expect_true(!sent_whole[entry], $sformatf("%s: failed line written", cases[c].what));
        expect_true(reported_lost(lines[c]), $sformatf("%s: line not reported lost",
                                                       cases[c].what));
      end
    end
    strobe_summary = $sformatf("%0d entries, %0d lost", cases.size(),
                               lost_lines.size() - lost_before);
  endtask

  function automatic line_data_t strobe_mask(line_strb_t strobes);
    line_data_t mask;
    for (int unsigned b = 0; b < LINE_BYTES; b++) mask[8*b+:8] = {8{strobes[b]}};
    return mask;
  endfunction

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    alloc = '0;
    line_write = 1'b0;
    line_write_entry = '0;
    line_write_data = '0;
    line_write_good = '1;
    line_write_merge = 1'b0;
    line_write_failed = 1'b0;
    beat_write = '0;
    failed_query_line = '0;
    seal = '0;
    seal_dirty = '0;
    work = '0;
    aw_ready = 1'b0;
    b_valid = 1'b0;
    b_id = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    test_four_passes();
    test_register_kept();
    test_strobes();

    $display("fl2_victim_tb: %0d checks, AW order with every entry waiting %s, strobes of %s",
             checks, four_pass_order, strobe_summary);
    if (errors != 0) $fatal(1, "fl2_victim_tb: FAIL (%0d errors)", errors);
    $display("fl2_victim_tb: PASS");
    $finish;
  end

  initial begin
    wait (cycle > MAX_CYCLES);
    $fatal(1, "fl2_victim_tb: FAIL (time-out after %0d cycles)", MAX_CYCLES);
  end

endmodule
