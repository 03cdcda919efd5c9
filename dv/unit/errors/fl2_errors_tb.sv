// Error path test: lost-line list, error report queue and scrubber against small models
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module fl2_errors_tb;
  import fl2_pkg::*;
  import fl2_bank_pkg::*;

  localparam int unsigned SOURCES = 5;
  localparam int unsigned BANK = 0;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;
  longint unsigned checks;

  function automatic void expect_equal(string what, longint unsigned actual, longint unsigned wanted);
    checks++;
    if (actual !== wanted) begin
      errors++;
      $error("%s: got %0h, expected %0h", what, actual, wanted);
    end
  endfunction

  // Units under test
  logic insert;
  line_addr_t insert_line;
  logic overflow;
  line_addr_t query_line;
  logic query_hit;
  logic clear;
  lost_idx_t clear_entry;
  logic clear_all;
  lost_entry_t [LOST_ENTRIES-1:0] entries;

  fl2_lost_list u_lost_list (
      .clk(clk),
      .rst_n(rst_n),
      .insert(insert),
      .insert_line(insert_line),
      .overflow(overflow),
      .query_line(query_line),
      .query_hit(query_hit),
      .clear(clear),
      .clear_entry(clear_entry),
      .clear_all(clear_all),
      .entries(entries)
  );

  logic [SOURCES-1:0] in_valid;
  err_report_t [SOURCES-1:0] in_report;
  logic out_valid;
  err_report_t out_report;

  fl2_err_queue #(
      .SOURCES(SOURCES)
  ) u_err_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_report(in_report),
      .out_valid(out_valid),
      .out_report(out_report)
  );

  logic scrub_enable;
  logic [23:0] scrub_interval;
  logic correct_valid;
  line_addr_t correct_line;
  work_req_t scrub_req;
  logic scrub_grant;

  fl2_scrubber #(
      .BANK_ID(BANK)
  ) u_scrubber (
      .clk(clk),
      .rst_n(rst_n),
      .enable(scrub_enable),
      .interval(scrub_interval),
      .correct_valid(correct_valid),
      .correct_line(correct_line),
      .refetch_valid(1'b0),
      .refetch_line('0),
      .refetch_way('0),
      .room(1'b1),
      .revisit(1'b0),
      .refetch_busy(),
      .refetch_p2(),
      .refetch_queued(),
      .refetch_queued_way(),
      .req(scrub_req),
      .grant(scrub_grant)
  );

  // Lost-line list model: lowest free entry, no duplicates, clears of the same cycle free
  // their entries first
  lost_entry_t [LOST_ENTRIES-1:0] lost_model;
  int unsigned lost_overflows_model;
  int unsigned lost_overflows_seen;

  task automatic lost_step();
    bit listed;
    int free_entry;
    insert = $urandom_range(0, 2) == 0;
    insert_line = line_addr_t'($urandom_range(0, 11));
    clear = $urandom_range(0, 6) == 0;
    clear_entry = lost_idx_t'($urandom);
    clear_all = $urandom_range(0, 40) == 0;
    query_line = line_addr_t'($urandom_range(0, 11));
    #1;
    listed = 1'b0;
    foreach (lost_model[entry]) begin
      listed |= lost_model[entry].valid && lost_model[entry].line == query_line;
    end
    expect_equal("lost query", query_hit, listed);
    @(negedge clk);
    foreach (lost_model[entry]) begin
      if (clear_all || (clear && clear_entry == lost_idx_t'(entry))) lost_model[entry].valid = 0;
    end
    if (insert) begin
      listed = 1'b0;
      free_entry = -1;
      for (int entry = LOST_ENTRIES - 1; entry >= 0; entry--) begin
        if (!lost_model[entry].valid) free_entry = entry;
        listed |= lost_model[entry].valid && lost_model[entry].line == insert_line;
      end
      if (!listed && free_entry >= 0) begin
        lost_model[free_entry].valid = 1'b1;
        lost_model[free_entry].line = insert_line;
      end else if (!listed) begin
        lost_overflows_model++;
      end
    end
    insert = 1'b0;
    clear = 1'b0;
    clear_all = 1'b0;
    foreach (lost_model[entry]) begin
      expect_equal($sformatf("lost entry %0d valid", entry), entries[entry].valid,
                   lost_model[entry].valid);
      if (lost_model[entry].valid) begin
        expect_equal($sformatf("lost entry %0d line", entry), entries[entry].line,
                     lost_model[entry].line);
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && overflow) lost_overflows_seen++;
  end

  // Report queue model: every report is sent once, and each output is one that its source
  // sent; the queue never saturates in this test
  int unsigned reports_in[SOURCES];
  int unsigned reports_out[SOURCES];
  bit seen_report[SOURCES][err_report_t];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned source = 0; source < SOURCES; source++) begin
        if (in_valid[source]) begin
          reports_in[source]++;
          seen_report[source][in_report[source]] = 1'b1;
        end
      end
      if (out_valid) begin
        bit found;
        found = 1'b0;
        for (int unsigned source = 0; source < SOURCES; source++) begin
          if (!found && seen_report[source].exists(out_report)) begin
            found = 1'b1;
            reports_out[source]++;
          end
        end
        checks++;
        if (!found) begin
          errors++;
          $error("report %h was never sent by a source", out_report);
        end
      end
    end
  end

  task automatic queue_burst(int unsigned cycles, int unsigned percent);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      for (int unsigned source = 0; source < SOURCES; source++) begin
        in_valid[source] = $urandom_range(0, 99) < percent;
        in_report[source] = '{
            err_class: err_class_e'($urandom_range(0, 5)),
            array: err_array_e'(source % 3),
            set: set_idx_t'($urandom),
            way: way_idx_t'($urandom),
            line: line_addr_t'({source[2:0], 20'($urandom)})
        };
      end
      @(negedge clk);
    end
    in_valid = '0;
  endtask

  // Scrubber model: set/way order, spacing from the last scrub grant, corrections first
  int unsigned scrub_set;
  int unsigned scrub_way;
  int unsigned since_grant;
  int unsigned scrub_grants;
  int unsigned corrections;
  line_addr_t pending_correction;
  bit correction_pending;

  task automatic scrub_run(int unsigned cycles, int unsigned interval);
    bit granted_correction;
    // A new interval is loaded while the scrubber is off
    scrub_interval = 24'(interval);
    @(negedge clk);
    scrub_enable = 1'b1;
    since_grant = 0;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      correct_valid = $urandom_range(0, 40) == 0;
      correct_line = line_addr_t'($urandom);
      scrub_grant = scrub_req.valid && $urandom_range(0, 3) != 0;
      #1;
      if (correction_pending) begin
        expect_equal("correction offered", scrub_req.valid && scrub_req.by_line, 1);
        expect_equal("correction line", scrub_req.line, pending_correction);
      end else if (scrub_req.valid) begin
        expect_equal("scrub spacing", since_grant + 1 >= interval, 1);
        expect_equal("scrub set", line_set(scrub_req.line), scrub_set);
        expect_equal("scrub way", scrub_req.way, scrub_way);
        expect_equal("scrub kind", scrub_req.kind, WORK_SCRUB);
      end else begin
        expect_equal("scrub due", since_grant + 1 < interval, 1);
      end
      granted_correction = scrub_grant && scrub_req.by_line;
      @(negedge clk);
      since_grant++;
      if (granted_correction) begin
        correction_pending = 1'b0;
        corrections++;
      end else if (scrub_grant) begin
        scrub_grants++;
        since_grant = 0;
        scrub_way = (scrub_way + 1) % NUM_WAYS;
        if (scrub_way == 0) scrub_set = (scrub_set + 1) % SETS_PER_BANK;
      end
      if (correct_valid && !correction_pending) begin
        correction_pending = 1'b1;
        pending_correction = correct_line;
      end
      correct_valid = 1'b0;
      scrub_grant = 1'b0;
    end
    scrub_enable = 1'b0;
    // A pending correction still goes out with the scrubber off
    if (correction_pending) begin
      scrub_grant = 1'b1;
      #1;
      expect_equal("correction while off", scrub_req.valid && scrub_req.by_line, 1);
      @(negedge clk);
      scrub_grant = 1'b0;
      correction_pending = 1'b0;
      corrections++;
    end
  endtask

  initial begin : run
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    insert = 1'b0;
    clear = 1'b0;
    clear_all = 1'b0;
    insert_line = '0;
    clear_entry = '0;
    query_line = '0;
    in_valid = '0;
    in_report = '0;
    scrub_enable = 1'b0;
    scrub_interval = 24'd16;
    correct_valid = 1'b0;
    correct_line = '0;
    scrub_grant = 1'b0;
    lost_model = '0;
    lost_overflows_model = 0;
    lost_overflows_seen = 0;
    scrub_set = 0;
    scrub_way = 0;
    scrub_grants = 0;
    corrections = 0;
    correction_pending = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Lost-line list
    for (int unsigned step = 0; step < 3000; step++) lost_step();
    expect_equal("lost overflows", lost_overflows_seen, lost_overflows_model);
    checks++;
    if (lost_overflows_model == 0) begin
      errors++;
      $error("the lost-line test never filled the list");
    end

    // Report queue: light, heavy and every source at once
    queue_burst(400, 5);
    queue_burst(20, 50);
    queue_burst(3, 100);
    repeat (60) @(negedge clk);
    for (int unsigned source = 0; source < SOURCES; source++) begin
      expect_equal($sformatf("reports of source %0d", source), reports_out[source],
                   reports_in[source]);
    end

    // Scrubber at the shortest interval and at a longer one
    scrub_run(600, 16);
    scrub_run(400, 37);
    checks++;
    if (scrub_grants < 20 || corrections == 0) begin
      errors++;
      $error("scrubber made %0d reads and %0d corrections", scrub_grants, corrections);
    end

    $display("errors unit: %0d checks, %0d lost overflows, %0d scrub reads, %0d corrections",
             checks, lost_overflows_seen, scrub_grants, corrections);
    if (errors != 0) $fatal(1, "errors unit: FAIL (%0d errors)", errors);
    $display("errors unit: PASS");
    $finish;
  end

  initial begin : watchdog
    #2ms;
    $fatal(1, "errors unit: time-out");
  end

endmodule
