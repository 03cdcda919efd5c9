// Register block test: register map, strobes, commit handshake and interrupts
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
  localparam int unsigned IRQ_COMMIT_DONE = 4;
  localparam int unsigned IRQ_COMMIT_REJECTED = 5;

  // Build register values as the specification lists them
`ifdef FL2_CFG_SMALL
  localparam logic [31:0] BUILD_VALUE = 32'h8008_2208;
`elsif FL2_CFG_FORMAL
  localparam logic [31:0] BUILD_VALUE = 32'h0404_1204;
`else
  localparam logic [31:0] BUILD_VALUE = 32'h4010_4410;
`endif

  logic clk;
  logic rst_n;
  logic irq_corrected;
  logic irq_uncorrectable;
  logic irq_fatal;
  logic irq_maint;

  fl2_apb_if apb ();
  fl2_cfg_bus_if cfg ();

  fl2_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .cfg(cfg),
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

  // Walker, scrubber and error status of the banks stay idle in these tests
  assign cfg.walk_busy = '0;
  assign cfg.walk_lost = '0;
  assign cfg.err_valid = '0;
  assign cfg.err_report = '0;
  assign cfg.lost = '0;
  assign cfg.lost_overflow = '0;

  // Bank models: initialisation after reset, commit_done under test control
  int unsigned init_delay[NUM_BANKS];
  bit banks_release;
  int unsigned done_delay[NUM_BANKS];
  int unsigned pulses;
  way_mask_t [NUM_CORES-1:0] pulse_masks;

  always @(negedge clk) begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (!rst_n) begin
        cfg.init_done[bank]   = 1'b0;
        cfg.commit_done[bank] = 1'b0;
      end else begin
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
    check_read(STATUS, {30'd0, busy, 1'b1}, "STATUS");
    for (int unsigned core = 0; core < 4; core++) begin
      check_read(MASK_SHADOW + 12'(4 * core), shadow[core], "MASK_SHADOW");
      check_read(MASK_ACTIVE + 12'(4 * core), active[core], "MASK_ACTIVE");
    end
    check_read(COMMIT, '0, "COMMIT");
    check_read(COMMIT_STATUS, {29'd0, rejected, done, busy}, "COMMIT_STATUS");
    check_read(IRQ_STATUS, irq_status, "IRQ_STATUS");
    check_read(IRQ_ENABLE, irq_enable, "IRQ_ENABLE");
    check_irq_outputs();
  endtask

  // Write commit and predict acceptance
  task automatic commit(logic [3:0] strb = 4'hf);
    bit usable;
    usable = 1'b1;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if (shadow[core] == '0) usable = 1'b0;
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
      init_delay[bank] = SETS_PER_BANK + $urandom_range(0, 5);
    end
    repeat ($urandom_range(2, 5)) @(negedge clk);
    model_reset();
    pulses = 0;
    expected_pulses = 0;
  endtask

  initial begin : run
    logic [31:0] data;
    logic [3:0] strb;
    int unsigned core;

    errors = 0;
    checks = 0;
    banks_release = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;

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

      // Commit in the first cycle after reset waits for initialisation
      commit();
      check_read(STATUS, 32'(2), "STATUS before initialisation");
      expect_equal("no pulse before initialisation", pulses, 0);
      wait (&cfg.init_done);
      @(negedge clk);
      check_read(COMMIT_STATUS, 32'(1), "commit busy after initialisation");
      finish_commit();
      check_all_registers();

      // Random register traffic
      for (int unsigned step = 0; step < 400; step++) begin
        strb = ($urandom_range(2) == 0) ? 4'($urandom) : 4'hf;
        case ($urandom_range(
            9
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
          default: begin
            data = $urandom;
            apb_write(12'h048 + 12'(4 * $urandom_range(0, 1000)), data, strb);
          end
        endcase
        if (step % 50 == 49) check_all_registers();
      end
      if (busy) finish_commit();
      check_all_registers();
    end

    $display("regs: %0d commit pulses in the last round, %0d checks, %0d errors", pulses, checks,
             errors);
    if (errors != 0) $fatal(1, "regs: FAIL");
    $display("regs: PASS");
    $finish;
  end

  initial begin : watchdog
    #5ms;
    $fatal(1, "regs: time-out");
  end

endmodule
