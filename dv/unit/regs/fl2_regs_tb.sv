// Register block test: register map, strobes, commit, retirement, maintenance, error log
// and interrupts
/* verilator lint_off BLKSEQ */
module fl2_regs_tb;
  import fl2_pkg::*;

  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] BUILD = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] MASK_SHADOW = 12'h010;
  localparam logic [11:0] MASK_ACTIVE = 12'h020;
  localparam logic [11:0] COMMIT = 12'h030;
  localparam logic [11:0] COMMIT_STATUS = 12'h034;
  localparam logic [11:0] IRQ_STATUS = 12'h040;
  localparam logic [11:0] IRQ_ENABLE = 12'h044;
  localparam logic [11:0] RETIRE = 12'h050;
  localparam logic [11:0] RECOMMISSION = 12'h054;
  localparam logic [11:0] RETIRED = 12'h058;
  localparam logic [11:0] RETIRE_STATUS = 12'h05C;
  localparam logic [11:0] MAINT_CMD = 12'h060;
  localparam logic [11:0] MAINT_SETWAY = 12'h064;
  localparam logic [11:0] MAINT_START = 12'h068;
  localparam logic [11:0] MAINT_END = 12'h06C;
  localparam logic [11:0] MAINT_STATUS = 12'h070;
  localparam logic [11:0] WALK_RATE = 12'h088;
  localparam int unsigned IRQ_COMMIT_DONE = 4;
  localparam int unsigned IRQ_COMMIT_REJECTED = 5;
  localparam int unsigned IRQ_RETIRE_DONE = 6;
  localparam int unsigned IRQ_RETIRE_REJECTED = 7;
  localparam int unsigned IRQ_MAINT_DONE = 8;
  localparam int unsigned IRQ_MAINT_REJECTED = 9;
  localparam longint unsigned CACHE_LINES = NUM_BANKS * SETS_PER_BANK * NUM_WAYS;

  // Build register values as the specification lists them
`ifdef FL2_CFG_SMALL
  localparam logic [31:0] BUILD_VALUE = 32'h8008_2208;
`elsif FL2_CFG_FORMAL
  localparam logic [31:0] BUILD_VALUE = 32'h0404_1202;
`else
  localparam logic [31:0] BUILD_VALUE = 32'h4010_4410;
`endif

  logic clk;
  logic rst_n;
  logic irq_corrected;
  logic irq_uncorrectable;
  logic irq_fatal;
  logic irq_maint;
  logic [NUM_CORES-1:0] unsupported_read;
  logic [NUM_CORES-1:0] unsupported_write;

  fl2_apb_if apb ();
  fl2_cfg_bus_if cfg ();

  fl2_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .cfg_reconfig(cfg),
      .cfg_errors(cfg),
      .unsupported_read(unsupported_read),
      .unsupported_write(unsupported_write),
      .irq_corrected(irq_corrected),
      .irq_uncorrectable(irq_uncorrectable),
      .irq_fatal(irq_fatal),
      .irq_maint(irq_maint)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;
  longint unsigned checks;

  function automatic void expect_equal(string what, logic [31:0] actual, logic [31:0] wanted);
    checks++;
    if (actual !== wanted) begin
      errors++;
      $error("%s: got %h, expected %h", what, actual, wanted);
    end
  endfunction

  // Error sources of the banks are driven by the error test only

  // Bank models: initialisation after reset, commit_done under test control
  int unsigned init_delay[NUM_BANKS];
  bit banks_release;
  int unsigned done_delay[NUM_BANKS];
  int unsigned pulses;
  way_mask_t [NUM_CORES-1:0] pulse_masks;

  bit walk_release;
  bit walk_lose;
  int unsigned walk_delay[NUM_BANKS];
  int unsigned walk_pulses;
  logic [NUM_BANKS-1:0] walk_banks_seen;
  walk_cmd_t walk_cmd_seen;

  always @(negedge clk) begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      cfg.walk_lost[bank] = 1'b0;
      if (!rst_n) begin
        cfg.init_done[bank]   = 1'b0;
        cfg.commit_done[bank] = 1'b0;
        cfg.walk_busy[bank]   = 1'b0;
      end else begin
        if (cfg.walk_start[bank]) begin
          cfg.walk_busy[bank] = 1'b1;
        end else if (cfg.walk_busy[bank] && walk_release) begin
          if (walk_delay[bank] != 0) begin
            walk_delay[bank]--;
          end else begin
            cfg.walk_busy[bank] = 1'b0;
            cfg.walk_lost[bank] = walk_lose;
          end
        end
        if (init_delay[bank] != 0) init_delay[bank]--;
        cfg.init_done[bank] = init_delay[bank] == 0;
        if (cfg.commit) begin
          cfg.commit_done[bank] = 1'b0;
        end else if (banks_release && !cfg.commit_done[bank]) begin
          if (done_delay[bank] != 0) done_delay[bank]--;
          else cfg.commit_done[bank] = 1'b1;
        end
      end
    end
    if (rst_n && cfg.walk_start != '0) begin
      walk_pulses++;
      walk_banks_seen = cfg.walk_start;
      walk_cmd_seen = cfg.walk_cmd;
      checks++;
      if (!(&cfg.init_done)) begin
        errors++;
        $error("walk start before every bank initialised");
      end
    end
    if (rst_n && cfg.commit) begin
      pulses++;
      pulse_masks = cfg.mask_next;
      checks++;
      if (!(&cfg.init_done)) begin
        errors++;
        $error("commit pulse before every bank initialised");
      end
    end
  end

  // APB host
  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf);
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = 1'b1;
    apb.paddr = addr;
    apb.pwdata = data;
    apb.pstrb = strb;
    @(negedge clk);
    apb.penable = 1'b1;
    do @(negedge clk); while (!apb.pready);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    checks++;
    if (apb.pslverr !== 1'b0) begin
      errors++;
      $error("PSLVERR on write of %h", addr);
    end
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = addr;
    @(negedge clk);
    apb.penable = 1'b1;
    while (!apb.pready) @(negedge clk);
    data = apb.prdata;
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic check_read(logic [11:0] addr, logic [31:0] wanted, string what);
    logic [31:0] data;
    apb_read(addr, data);
    expect_equal($sformatf("%s (%h)", what, addr), data, wanted);
  endtask

  // Reference register state, from the specification
  logic [31:0] shadow[4];
  logic [31:0] active[4];
  logic [31:0] irq_status;
  logic [31:0] irq_enable;
  bit done;
  bit rejected;
  bit busy;
  logic [31:0] pending[4];
  int unsigned expected_pulses;
  logic [31:0] retired;
  logic [31:0] retiring;
  bit retire_busy;
  bit maint_busy;
  logic [3:1] retire_flags;
  logic [3:1] maint_flags;
  logic [3:0] last_way;
  logic [31:0] setway;
  logic [31:0] range_start;
  logic [31:0] range_end;
  logic [31:0] walk_rate;
  walk_cmd_t expected_cmd;
  logic [NUM_BANKS-1:0] expected_banks;
  int unsigned expected_walks;
  int unsigned retire_accepts;
  int unsigned retire_rejects;
  int unsigned maint_accepts;
  int unsigned maint_rejects;

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] way_bits();
    return 32'((64'd1 << NUM_WAYS) - 1);
  endfunction

  function automatic void model_reset();
    for (int unsigned core = 0; core < 4; core++) begin
      shadow[core] = (core < NUM_CORES) ? way_bits() : '0;
      active[core] = shadow[core];
    end
    irq_status = '0;
    irq_enable = '0;
    done = 1'b0;
    rejected = 1'b0;
    busy = 1'b0;
    retired = '0;
    retiring = '0;
    retire_busy = 1'b0;
    maint_busy = 1'b0;
    retire_flags = '0;
    maint_flags = '0;
    last_way = '0;
    setway = '0;
    range_start = '0;
    range_end = '0;
    walk_rate = 32'd8;
    expected_walks = 0;
  endfunction

  // Stored bits of MAINT_SETWAY
  function automatic logic [31:0] setway_bits();
    return 32'h8003_7F0F;
  endfunction

  function automatic void check_irq_outputs();
    logic [9:0] active_irq;
    active_irq = 10'(irq_status & irq_enable);
    expect_equal("irq_corrected", 32'(irq_corrected), 32'(active_irq[0]));
    expect_equal("irq_uncorrectable", 32'(irq_uncorrectable), 32'(active_irq[1] | active_irq[3]));
    expect_equal("irq_fatal", 32'(irq_fatal), 32'(active_irq[2]));
    expect_equal("irq_maint", 32'(irq_maint), 32'(|active_irq[9:4]));
  endfunction

  task automatic check_all_registers();
    check_read(ID, 32'h464C_3201, "ID");
    check_read(BUILD, BUILD_VALUE, "BUILD");
    check_read(STATUS, {28'd0, maint_busy, retire_busy, busy, 1'b1}, "STATUS");
    for (int unsigned core = 0; core < 4; core++) begin
      check_read(MASK_SHADOW + 12'(4 * core), shadow[core], "MASK_SHADOW");
      check_read(MASK_ACTIVE + 12'(4 * core), active[core], "MASK_ACTIVE");
    end
    check_read(COMMIT, '0, "COMMIT");
    check_read(COMMIT_STATUS, {29'd0, rejected, done, busy}, "COMMIT_STATUS");
    check_read(IRQ_STATUS, irq_status, "IRQ_STATUS");
    check_read(IRQ_ENABLE, irq_enable, "IRQ_ENABLE");
    check_read(RETIRED, retired, "RETIRED");
    check_read(RETIRE_STATUS, {12'd0, last_way, 12'd0, retire_flags, retire_busy},
               "RETIRE_STATUS");
    check_read(MAINT_STATUS, {28'd0, maint_flags, maint_busy}, "MAINT_STATUS");
    check_read(MAINT_SETWAY, setway, "MAINT_SETWAY");
    check_read(MAINT_START, range_start, "MAINT_START");
    check_read(MAINT_END, range_end, "MAINT_END");
    check_read(WALK_RATE, walk_rate, "WALK_RATE");
    check_read(RETIRE, '0, "RETIRE");
    check_read(MAINT_CMD, '0, "MAINT_CMD");
    check_irq_outputs();
  endtask

  // Ways a core can still allocate into
  function automatic bit cores_keep_a_way(logic [31:0] masks[4], logic [31:0] out_of_use);
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if ((masks[core] & ~out_of_use & way_bits()) == '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic retire(logic [3:0] way, logic [3:0] strb = 4'hf);
    logic [31:0] without;
    apb_write(RETIRE, 32'(way), strb);
    if (!strb[0]) return;
    without = retired | retiring | (32'd1 << way);
    if (retire_busy || maint_busy || 32'(way) >= NUM_WAYS || retired[5'(way)]
        || !cores_keep_a_way(active, without) || (busy && !cores_keep_a_way(pending, without)))
        begin
      retire_flags[2] = 1'b1;
      irq_status[IRQ_RETIRE_REJECTED] = 1'b1;
      retire_rejects++;
    end else begin
      retire_accepts++;
      retire_busy = 1'b1;
      retire_flags = '0;
      retiring = 32'd1 << way;
      last_way = way;
      expected_cmd = '0;
      expected_cmd.kind = WORK_RETIRE;
      expected_cmd.scope = WALK_WAY;
      expected_cmd.way = way_idx_t'(way);
      expected_cmd.last_line = '1;
      expected_banks = '1;
      expected_walks++;
    end
  endtask

  task automatic recommission(logic [3:0] way, logic [3:0] strb = 4'hf);
    apb_write(RECOMMISSION, 32'(way), strb);
    if (!strb[0]) return;
    if (retire_busy || 32'(way) >= NUM_WAYS || !retired[5'(way)]) begin
      retire_flags[2] = 1'b1;
      irq_status[IRQ_RETIRE_REJECTED] = 1'b1;
    end else begin
      retired[5'(way)] = 1'b0;
      retire_flags = 3'b001;
      last_way = way;
      irq_status[IRQ_RETIRE_DONE] = 1'b1;
    end
  endtask

  task automatic maint(logic [31:0] command, logic [3:0] strb = 4'hf);
    bit range;
    apb_write(MAINT_CMD, command, strb);
    if (!strb[0]) return;
    range = command[4];
    if (retire_busy || maint_busy || command[1:0] == 2'd0 || (range && range_end < range_start)
        || (!range && !setway[31] && (32'(setway[3:0]) >= NUM_WAYS
        || 32'(setway[14:8]) >= SETS_PER_BANK || 32'(setway[17:16]) >= NUM_BANKS))) begin
      maint_flags[2] = 1'b1;
      irq_status[IRQ_MAINT_REJECTED] = 1'b1;
      maint_rejects++;
      return;
    end
    maint_accepts++;
    maint_busy = 1'b1;
    maint_flags = '0;
    expected_cmd = '0;
    case (command[1:0])
      2'd1: expected_cmd.kind = WORK_CLEAN;
      2'd2: expected_cmd.kind = WORK_INVALIDATE;
      default: expected_cmd.kind = WORK_CLEAN_INVALIDATE;
    endcase
    expected_cmd.way = way_idx_t'(setway[3:0]);
    expected_cmd.set = set_idx_t'(setway[14:8]);
    expected_cmd.last_line = '1;
    expected_banks = '1;
    if (range) begin
      expected_cmd.first_line = line_addr_t'(range_start >> 6);
      expected_cmd.last_line = line_addr_t'(range_end >> 6);
      expected_cmd.scope = (longint'(range_end[31:6]) - longint'(range_start[31:6]) + 1
          > longint'(CACHE_LINES)) ? WALK_ALL : WALK_RANGE;
    end else if (setway[31]) begin
      expected_cmd.scope = WALK_ALL;
    end else begin
      expected_cmd.scope = WALK_ENTRY;
      expected_banks = NUM_BANKS'(1) << setway[17:16];
    end
    expected_walks++;
  endtask

  // Let the banks finish their walks and wait for the command to complete
  task automatic finish_walk();
    logic [31:0] status;
    int unsigned polls;
    bit lose;
    lose = $urandom_range(3) == 0;
    walk_lose = lose;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) walk_delay[bank] = $urandom_range(0, 20);
    walk_release = 1'b1;
    polls = 0;
    do begin
      apb_read(STATUS, status);
      polls++;
    end while ((status[2] || status[3]) && polls < 100);
    walk_release = 1'b0;
    walk_lose = 1'b0;
    expect_equal("walk finished", status & 32'hc, 32'(0));
    expect_equal("walk pulses", walk_pulses, expected_walks);
    expect_equal("walk banks", 32'(walk_banks_seen), 32'(expected_banks));
    checks++;
    if (walk_cmd_seen !== expected_cmd) begin
      errors++;
      $error("walk command %p, expected %p", walk_cmd_seen, expected_cmd);
    end
    if (retire_busy) begin
      retired |= retiring;
      retiring = '0;
      retire_busy = 1'b0;
      retire_flags[1] = 1'b1;
      if (lose) retire_flags[3] = 1'b1;
      irq_status[IRQ_RETIRE_DONE] = 1'b1;
    end else begin
      maint_busy = 1'b0;
      maint_flags[1] = 1'b1;
      if (lose) maint_flags[3] = 1'b1;
      irq_status[IRQ_MAINT_DONE] = 1'b1;
    end
  endtask

  // Write commit and predict acceptance
  task automatic commit(logic [3:0] strb = 4'hf);
    bit usable;
    usable = 1'b1;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if ((shadow[core] & ~(retired | retiring)) == '0) usable = 1'b0;
    end
    apb_write(COMMIT, 32'h1, strb);
    if (!strb[0]) return;
    if (busy || !usable) begin
      rejected = 1'b1;
      irq_status[IRQ_COMMIT_REJECTED] = 1'b1;
    end else begin
      busy = 1'b1;
      done = 1'b0;
      rejected = 1'b0;
      pending = shadow;
      expected_pulses++;
    end
  endtask

  // Let the banks finish and wait for the commit to complete
  task automatic finish_commit();
    logic [31:0] status;
    int unsigned polls;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) done_delay[bank] = $urandom_range(0, 12);
    banks_release = 1'b1;
    polls = 0;
    do begin
      apb_read(COMMIT_STATUS, status);
      polls++;
    end while (status[0] && polls < 100);
    banks_release = 1'b0;
    expect_equal("commit finished", status & 32'h1, 32'(0));
    expect_equal("pulses", pulses, expected_pulses);
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      expect_equal("pulse mask", 32'(pulse_masks[core]), pending[core]);
    end
    busy = 1'b0;
    done = 1'b1;
    irq_status[IRQ_COMMIT_DONE] = 1'b1;
    active = pending;
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      init_delay[bank] = SETS_PER_BANK + $urandom_range(10, 15);
    end
    repeat ($urandom_range(2, 5)) @(negedge clk);
    model_reset();
    pulses = 0;
    expected_pulses = 0;
    walk_pulses = 0;
  endtask


  // Error log, lost lines, scrubber and unsupported requests
  localparam logic [11:0] ADDR_UNSUPPORTED = 12'h048;
  localparam logic [11:0] ADDR_SCRUB_CTRL = 12'h080;
  localparam logic [11:0] ADDR_SCRUB_INTERVAL = 12'h084;
  localparam logic [11:0] ADDR_ERR_STATUS = 12'h090;
  localparam logic [11:0] ADDR_ERR_INFO = 12'h094;
  localparam logic [11:0] ADDR_ERR_ADDR = 12'h098;
  localparam logic [11:0] ADDR_ERR_CORRECTED = 12'h09C;
  localparam logic [11:0] ADDR_ERR_UNCORRECTABLE = 12'h0A0;
  localparam logic [11:0] ADDR_LOST_SELECT = 12'h0B0;
  localparam logic [11:0] ADDR_LOST_ENTRY = 12'h0B4;
  localparam logic [11:0] ADDR_LOST_CLEAR = 12'h0B8;
  localparam logic [11:0] ADDR_LOST_STATUS = 12'h0BC;

  bit log_valid;
  bit log_overflow;
  logic [31:0] log_info;
  logic [31:0] log_addr;
  logic [31:0] count_corrected;
  logic [31:0] count_uncorrectable;
  logic [31:0] unsupported_seen;
  int unsigned lost_clears;
  int unsigned lost_clear_alls;
  int unsigned lost_clear_bank;
  int unsigned lost_clear_entry_seen;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (cfg.lost_clear[bank]) begin
          lost_clears++;
          lost_clear_bank = bank;
          lost_clear_entry_seen = int'(cfg.lost_clear_entry);
        end
      end
      if (cfg.lost_clear_all) lost_clear_alls++;
    end
  end

  // One cycle of reports, as the specification defines the log
  task automatic drive_reports(logic [NUM_BANKS-1:0] valid);
    err_report_t report;
    bit armed;
    int unsigned reports;
    armed = !log_valid;
    reports = 0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      report.err_class = err_class_e'($urandom_range(0, 5));
      report.array = err_array_e'($urandom_range(0, 2));
      report.set = set_idx_t'($urandom);
      report.way = way_idx_t'($urandom);
      report.line = line_addr_t'($urandom);
      cfg.err_report[bank] = report;
      cfg.err_valid[bank] = valid[bank];
      if (!valid[bank]) continue;
      reports++;
      if (armed && reports == 1) begin
        log_valid = 1'b1;
        log_info = '0;
        log_info[2:0] = report.err_class;
        log_info[5:4] = report.array;
        log_info[8+:BANK_W] = BANK_W'(bank);
        log_info[16+:WAY_W] = report.way;
        log_info[24+:SET_W] = report.set;
        log_addr = {report.line, 6'd0};
      end else begin
        log_overflow = 1'b1;
      end
      if (report.err_class == ERR_CORRECTED) begin
        count_corrected++;
        irq_status[0] = 1'b1;
      end else begin
        count_uncorrectable++;
      end
      if (report.err_class inside {ERR_DOUBLE_DIRTY, ERR_MEM_READ, ERR_MEM_WRITE}) begin
        irq_status[1] = 1'b1;
      end
      if (report.err_class == ERR_TAG_DOUBLE) irq_status[2] = 1'b1;
    end
    @(negedge clk);
    cfg.err_valid = '0;
  endtask

  task automatic check_error_registers();
    check_read(ADDR_ERR_STATUS, {30'd0, log_overflow, log_valid}, "ERR_STATUS");
    check_read(ADDR_ERR_INFO, log_info, "ERR_INFO");
    check_read(ADDR_ERR_ADDR, log_addr, "ERR_ADDR");
    check_read(ADDR_ERR_CORRECTED, count_corrected, "ERR_CORRECTED");
    check_read(ADDR_ERR_UNCORRECTABLE, count_uncorrectable, "ERR_UNCORRECTABLE");
    check_read(ADDR_UNSUPPORTED, unsupported_seen, "UNSUPPORTED");
    check_read(IRQ_STATUS, irq_status, "IRQ_STATUS");
    check_irq_outputs();
  endtask

  task automatic test_errors();
    logic [31:0] data;
    logic [31:0] lost_line;
    logic [31:0] interval;
    logic [31:0] select;
    logic [3:0] strb;
    bit enable;
    int unsigned clears_before;

    // Start from a clean log, whatever the random traffic wrote
    apb_write(ADDR_ERR_STATUS, 32'h3);
    apb_write(ADDR_ERR_CORRECTED, 32'h0, 4'h1);
    apb_write(ADDR_ERR_UNCORRECTABLE, 32'h0, 4'h8);
    apb_write(ADDR_UNSUPPORTED, '1);
    apb_write(ADDR_LOST_STATUS, 32'h100);
    apb_write(IRQ_STATUS, 32'hf);
    irq_status[3:0] = '0;
    log_valid = 1'b0;
    log_overflow = 1'b0;
    log_info = '0;
    log_addr = '0;
    count_corrected = '0;
    count_uncorrectable = '0;
    unsupported_seen = '0;
    check_read(ADDR_ERR_STATUS, '0, "ERR_STATUS cleared");
    check_read(ADDR_ERR_CORRECTED, '0, "ERR_CORRECTED cleared");

    // Bursts of reports, several banks in one cycle among them
    for (int unsigned burst = 0; burst < 20; burst++) begin
      for (int unsigned cycle = 0; cycle < 6; cycle++) begin
        drive_reports(($urandom_range(0, 2) == 0) ? '0 : NUM_BANKS'($urandom));
      end
      check_error_registers();
      data = $urandom;
      apb_write(ADDR_ERR_STATUS, data);
      if (data[0]) log_valid = 1'b0;
      if (data[1]) log_overflow = 1'b0;
      if ($urandom_range(0, 3) == 0) begin
        apb_write(ADDR_ERR_CORRECTED, $urandom, 4'($urandom));
        count_corrected = '0;
      end
      if ($urandom_range(0, 3) == 0) begin
        apb_write(ADDR_ERR_UNCORRECTABLE, $urandom, 4'($urandom));
        count_uncorrectable = '0;
      end
      if ($urandom_range(0, 1) == 0) begin
        data = $urandom;
        apb_write(IRQ_STATUS, data);
        irq_status &= ~data;
      end
      irq_enable = $urandom & 32'h3ff;
      apb_write(IRQ_ENABLE, irq_enable);
    end
    check_error_registers();

    // A report in the cycle of the clearing write is captured
    drive_reports('1);
    fork
      apb_write(ADDR_ERR_STATUS, 32'h1);
      begin
        @(negedge clk);
        log_valid = 1'b0;
        drive_reports(NUM_BANKS'(1));
      end
    join
    check_error_registers();

    // Unsupported requests, sticky until written with 1
    for (int unsigned step = 0; step < 10; step++) begin
      unsupported_read = NUM_CORES'($urandom);
      unsupported_write = NUM_CORES'($urandom);
      unsupported_seen[NUM_CORES-1:0] |= unsupported_read;
      unsupported_seen[16+:NUM_CORES] |= unsupported_write;
      if ((unsupported_read | unsupported_write) != '0) irq_status[3] = 1'b1;
      @(negedge clk);
      unsupported_read = '0;
      unsupported_write = '0;
      if (step % 3 == 2) begin
        check_error_registers();
        data = $urandom;
        apb_write(ADDR_UNSUPPORTED, data);
        unsupported_seen &= ~data;
      end
    end
    check_error_registers();

    // Lost-line lists are read through ADDR_LOST_SELECT and cleared per entry or all at once
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      for (int unsigned entry = 0; entry < LOST_ENTRIES; entry++) begin
        cfg.lost[bank][entry].valid = 1'($urandom);
        cfg.lost[bank][entry].line = line_addr_t'($urandom);
      end
    end
    for (int unsigned bank = 0; bank < 4; bank++) begin
      for (int unsigned entry = 0; entry < LOST_ENTRIES; entry++) begin
        apb_write(ADDR_LOST_SELECT, 32'(bank << 8 | entry));
        check_read(ADDR_LOST_SELECT, 32'(bank << 8 | entry), "LOST_SELECT");
        lost_line = '0;
        if (bank < NUM_BANKS && cfg.lost[bank][entry].valid) begin
          lost_line = {cfg.lost[bank][entry].line, 6'd1};
        end else if (bank < NUM_BANKS) begin
          lost_line = {cfg.lost[bank][entry].line, 6'd0};
        end
        check_read(ADDR_LOST_ENTRY, lost_line, "LOST_ENTRY");
        clears_before = lost_clears;
        apb_write(ADDR_LOST_CLEAR, 32'h1);
        expect_equal("lost clears", lost_clears - clears_before, (bank < NUM_BANKS) ? 1 : 0);
        if (bank < NUM_BANKS) begin
          expect_equal("lost clear bank", lost_clear_bank, bank);
          expect_equal("lost clear entry", lost_clear_entry_seen, entry);
        end
      end
    end
    data = '0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      for (int unsigned entry = 0; entry < LOST_ENTRIES; entry++) begin
        data[bank] |= cfg.lost[bank][entry].valid;
      end
    end
    check_read(ADDR_LOST_STATUS, data, "LOST_STATUS");
    clears_before = lost_clear_alls;
    apb_write(ADDR_LOST_CLEAR, 32'h2);
    apb_write(ADDR_LOST_CLEAR, 32'h2, 4'h2);
    expect_equal("clear all", lost_clear_alls - clears_before, 1);
    cfg.lost_overflow[NUM_BANKS-1] = 1'b1;
    @(negedge clk);
    cfg.lost_overflow = '0;
    irq_status[2] = 1'b1;
    check_read(ADDR_LOST_STATUS, data | 32'h100, "LOST_STATUS overflow");
    check_error_registers();
    apb_write(ADDR_LOST_STATUS, 32'h1ff);
    check_read(ADDR_LOST_STATUS, data, "LOST_STATUS overflow cleared");
    cfg.lost = '0;

    // Scrubber controls, with short intervals raised to 16 on their way to the banks
    apb_write(ADDR_SCRUB_INTERVAL, 32'h1000);
    interval = 32'h1000;
    enable = 1'b0;
    for (int unsigned step = 0; step < 12; step++) begin
      strb = (step < 4) ? 4'hf : 4'($urandom);
      data = (step % 3 == 0) ? 32'($urandom_range(0, 20)) : $urandom;
      apb_write(ADDR_SCRUB_INTERVAL, data, strb);
      interval = ((interval & ~strobe_mask(strb)) | (data & strobe_mask(strb))) & 32'hff_ffff;
      data = $urandom;
      apb_write(ADDR_SCRUB_CTRL, data, strb);
      if (strb[0]) enable = data[0];
      check_read(ADDR_SCRUB_INTERVAL, interval, "SCRUB_INTERVAL");
      check_read(ADDR_SCRUB_CTRL, 32'(enable), "SCRUB_CTRL");
      expect_equal("scrub_enable", 32'(cfg.scrub_enable), 32'(enable));
      expect_equal("scrub_interval", 32'(cfg.scrub_interval), (interval < 16) ? 32'd16 : interval);
    end
    apb_write(ADDR_SCRUB_CTRL, 32'h0);

    // LOST_SELECT keeps the bytes whose strobe is low
    apb_write(ADDR_LOST_SELECT, 32'h0000_0201);
    for (int unsigned step = 0; step < 8; step++) begin
      strb = 4'($urandom);
      data = $urandom;
      select = 32'h0000_0201;
      select = ((select & ~strobe_mask(strb)) | (data & strobe_mask(strb))) & 32'h0000_0303;
      apb_write(ADDR_LOST_SELECT, data, strb);
      check_read(ADDR_LOST_SELECT, select, "LOST_SELECT with strobes");
      apb_write(ADDR_LOST_SELECT, 32'h0000_0201);
    end
  endtask

  initial begin : run
    logic [31:0] data;
    logic [3:0] strb;
    int unsigned core;

    errors = 0;
    checks = 0;
    retire_accepts = 0;
    retire_rejects = 0;
    maint_accepts = 0;
    maint_rejects = 0;
    banks_release = 1'b0;
    walk_release = 1'b0;
    walk_lose = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;
    cfg.err_valid = '0;
    cfg.err_report = '0;
    cfg.lost = '0;
    cfg.lost_overflow = '0;
    unsupported_read = '0;
    unsupported_write = '0;

    for (int unsigned round = 0; round < 3; round++) begin
      // A write held on the bus through reset must not land
      apb.psel = 1'b1;
      apb.penable = 1'b1;
      apb.pwrite = 1'b1;
      apb.paddr = IRQ_ENABLE;
      apb.pwdata = '1;
      apb.pstrb = '1;
      apply_reset();
      checks++;
      if (apb.pready !== 1'b0) begin
        errors++;
        $error("PREADY high in reset");
      end
      rst_n = 1'b1;
      apb.psel = 1'b0;
      apb.penable = 1'b0;

      // Commands in the first cycles after reset wait for initialisation
      commit();
      if (round == 1) maint(32'h3);
      else retire(4'((round + 1) % NUM_WAYS));
      check_read(STATUS, (round == 1) ? 32'hA : 32'h6, "STATUS before initialisation");
      expect_equal("no pulse before initialisation", pulses, 0);
      expect_equal("no walk before initialisation", walk_pulses, 0);
      wait (&cfg.init_done);
      @(negedge clk);
      check_read(COMMIT_STATUS, 32'(1), "commit busy after initialisation");
      finish_commit();
      finish_walk();
      check_all_registers();

      // Random register traffic
      for (int unsigned step = 0; step < 400; step++) begin
        strb = ($urandom_range(2) == 0) ? 4'($urandom) : 4'hf;
        case ($urandom_range(
            17
        ))
          0, 1, 2: begin
            core = $urandom_range(3);
            data = ($urandom_range(4) == 0) ? 32'd0 : $urandom;
            apb_write(MASK_SHADOW + 12'(4 * core), data, strb);
            if (core < NUM_CORES) begin
              shadow[core] = (shadow[core] & ~(strobe_mask(strb) & way_bits())) |
                  (data & strobe_mask(strb) & way_bits());
            end
          end
          3: apb_write(MASK_ACTIVE + 12'(4 * $urandom_range(3)), $urandom, strb);
          4: commit(strb);
          5: if (busy) finish_commit();
          6: begin
            data = $urandom;
            apb_write(COMMIT_STATUS, data, strb);
            if (strb[0] && data[1]) done = 1'b0;
            if (strb[0] && data[2]) rejected = 1'b0;
          end
          7: begin
            data = $urandom;
            apb_write(IRQ_STATUS, data, strb);
            irq_status &= ~(data & strobe_mask(strb));
          end
          8: begin
            data = $urandom;
            apb_write(IRQ_ENABLE, data, strb);
            irq_enable = (irq_enable & ~strobe_mask(strb)) | (data & strobe_mask(strb) & 32'h3ff);
          end
          9: retire(4'($urandom_range(15)), strb);
          10: recommission(($urandom_range(1) == 0) ? 4'(last_way) : 4'($urandom), strb);
          11: begin
            data = ($urandom_range(3) == 0) ? 32'h8000_0000 | $urandom : $urandom & 32'h7fff_ffff;
            apb_write(MAINT_SETWAY, data, strb);
            setway = (setway & ~strobe_mask(strb)) | (data & strobe_mask(strb));
            setway &= setway_bits();
          end
          12: begin
            data = ($urandom_range(1) == 0) ? $urandom : range_end - 32'($urandom_range(4096)) * 64;
            apb_write(MAINT_START, data, strb);
            range_start = (range_start & ~strobe_mask(strb)) | (data & strobe_mask(strb) & ~32'h3f);
          end
          13: begin
            data = ($urandom_range(1) == 0) ? $urandom : range_start + 32'($urandom_range(4096)) * 64;
            apb_write(MAINT_END, data, strb);
            range_end = (range_end & ~strobe_mask(strb)) | (data & strobe_mask(strb) & ~32'h3f);
          end
          14: maint({27'($urandom), ($urandom_range(1) == 0), 2'($urandom), 2'($urandom)}, strb);
          15: if (retire_busy || maint_busy) finish_walk();
          16: begin
            data = $urandom;
            case ($urandom_range(2))
              0: begin
                apb_write(RETIRE_STATUS, data, strb);
                if (strb[0]) retire_flags &= ~data[3:1];
              end
              1: begin
                apb_write(MAINT_STATUS, data, strb);
                if (strb[0]) maint_flags &= ~data[3:1];
              end
              default: begin
                apb_write(WALK_RATE, data, strb);
                if (strb[0]) walk_rate = 32'(data[7:0]);
              end
            endcase
          end
          default: begin
            data = $urandom;
            apb_write(12'h0C0 + 12'(4 * $urandom_range(0, 900)), data, strb);
          end
        endcase
        if (step % 50 == 49) check_all_registers();
      end
      if (busy) finish_commit();
      if (retire_busy || maint_busy) finish_walk();
      check_all_registers();
      test_errors();
      check_all_registers();
    end

    $display("regs: %0d commit pulses in the last round, %0d checks, %0d errors", pulses, checks,
             errors);
    $display("regs: retirements %0d accepted %0d rejected, maintenance %0d accepted %0d rejected",
             retire_accepts, retire_rejects, maint_accepts, maint_rejects);
    if (errors != 0) $fatal(1, "regs: FAIL");
    $display("regs: PASS");
    $finish;
  end

  initial begin : watchdog
    #5ms;
    $fatal(1, "regs: time-out");
  end

endmodule
