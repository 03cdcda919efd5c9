// Write-back buffer test: AW order of request and walker entries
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
  logic failed_query_hit;
  logic line_write;
  wb_idx_t line_write_entry;
  line_data_t line_write_data;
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
      .failed_query_line('0),
      .failed_query_hit(failed_query_hit),
      .line_write(line_write),
      .line_write_entry(line_write_entry),
      .line_write_data(line_write_data),
      .line_write_failed(1'b0),
      .beat_write('0),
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
    end
  end

  // Entries are filled and then sealed separately, so the test decides when each one waits
  task automatic fill_entry(line_addr_t line, bit walker, output wb_idx_t entry);
    @(negedge clk);
    entry = free_idx;
    alloc = '{valid: 1'b1, line: line, dirty: 1'b1, sealed: 1'b0, notify: 1'b0, mshr: '0};
    work[entry] = walker;
    @(negedge clk);
    alloc = '0;
    line_write = 1'b1;
    line_write_entry = entry;
    line_write_data = {LINE_W / 32{32'(line)}};
    @(negedge clk);
    line_write = 1'b0;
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

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    alloc = '0;
    line_write = 1'b0;
    line_write_entry = '0;
    line_write_data = '0;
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

    $display("fl2_victim_tb: %0d checks, AW order with every entry waiting %s", checks,
             four_pass_order);
    if (errors != 0) $fatal(1, "fl2_victim_tb: FAIL (%0d errors)", errors);
    $display("fl2_victim_tb: PASS");
    $finish;
  end

  initial begin
    wait (cycle > MAX_CYCLES);
    $fatal(1, "fl2_victim_tb: FAIL (time-out after %0d cycles)", MAX_CYCLES);
  end

endmodule
