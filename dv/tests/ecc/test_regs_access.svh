// Register access types, reset values and interrupt outputs

  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_WO,
    ACCESS_CLEAR_ON_WRITE
  } access_e;

  typedef struct {
    string name;
    logic [APB_ADDR_W-1:0] offset;
    access_e access;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_desc_t;

  localparam logic [31:0] ALL_WAYS = 32'((64'h1 << NUM_WAYS) - 1);

  function automatic logic [31:0] build_value();
    return {8'(SETS_PER_BANK), 8'(NUM_MSHRS), 4'(NUM_BANKS), 4'(NUM_CORES), 8'(NUM_WAYS)};
  endfunction

  // The map of the specification with the state after initialisation
  function automatic void regs_map(ref reg_desc_t regs[$]);
    regs.delete();
    regs.push_back('{"ID", 12'h000, ACCESS_RO, 32'h464C_3201, '0});
    regs.push_back('{"BUILD", 12'h004, ACCESS_RO, build_value(), '0});
    regs.push_back('{"STATUS", 12'h008, ACCESS_RO, 32'h1, '0});
    for (int c = 0; c < 4; c++) begin
      regs.push_back('{$sformatf("MASK_SHADOW[%0d]", c), 12'(12'h010 + 4 * c),
                       (c < NUM_CORES) ? ACCESS_RW : ACCESS_RO,
                       (c < NUM_CORES) ? ALL_WAYS : '0, (c < NUM_CORES) ? ALL_WAYS : '0});
    end
    for (int c = 0; c < 4; c++) begin
      regs.push_back('{$sformatf("MASK_ACTIVE[%0d]", c), 12'(12'h020 + 4 * c), ACCESS_RO,
                       (c < NUM_CORES) ? ALL_WAYS : '0, '0});
    end
    regs.push_back('{"COMMIT", 12'h030, ACCESS_WO, '0, '0});
    regs.push_back('{"COMMIT_STATUS", 12'h034, ACCESS_W1C, '0, 32'h6});
    regs.push_back('{"IRQ_STATUS", 12'h040, ACCESS_W1C, '0, 32'h3FF});
    regs.push_back('{"IRQ_ENABLE", 12'h044, ACCESS_RW, '0, 32'h3FF});
    regs.push_back('{"UNSUPPORTED", 12'h048, ACCESS_W1C, '0,
                     32'(core_mask_t'('1)) | (32'(core_mask_t'('1)) << 16)});
    regs.push_back('{"RETIRE", 12'h050, ACCESS_WO, '0, '0});
    regs.push_back('{"RECOMMISSION", 12'h054, ACCESS_WO, '0, '0});
    regs.push_back('{"RETIRED", 12'h058, ACCESS_RO, '0, '0});
    regs.push_back('{"RETIRE_STATUS", 12'h05C, ACCESS_W1C, '0, 32'hE});
    regs.push_back('{"MAINT_CMD", 12'h060, ACCESS_WO, '0, '0});
    regs.push_back('{"MAINT_SETWAY", 12'h064, ACCESS_RW, '0, 32'h8003_7F0F});
    regs.push_back('{"MAINT_START", 12'h068, ACCESS_RW, '0, 32'hFFFF_FFC0});
    regs.push_back('{"MAINT_END", 12'h06C, ACCESS_RW, '0, 32'hFFFF_FFC0});
    regs.push_back('{"MAINT_STATUS", 12'h070, ACCESS_W1C, '0, 32'hE});
    regs.push_back('{"SCRUB_CTRL", 12'h080, ACCESS_RW, '0, 32'h1});
    regs.push_back('{"SCRUB_INTERVAL", 12'h084, ACCESS_RW, 32'h0000_1000, 32'h00FF_FFFF});
    regs.push_back('{"WALK_RATE", 12'h088, ACCESS_RW, 32'h0000_0008, 32'h0000_00FF});
    regs.push_back('{"ERR_STATUS", 12'h090, ACCESS_W1C, '0, 32'h3});
    regs.push_back('{"ERR_INFO", 12'h094, ACCESS_RO, '0, '0});
    regs.push_back('{"ERR_ADDR", 12'h098, ACCESS_RO, '0, '0});
    regs.push_back('{"ERR_CORRECTED", 12'h09C, ACCESS_CLEAR_ON_WRITE, '0, '0});
    regs.push_back('{"ERR_UNCORRECTABLE", 12'h0A0, ACCESS_CLEAR_ON_WRITE, '0, '0});
    regs.push_back('{"LOST_SELECT", 12'h0B0, ACCESS_RW, '0, 32'h0000_0303});
    regs.push_back('{"LOST_ENTRY", 12'h0B4, ACCESS_RO, '0, '0});
    regs.push_back('{"LOST_CLEAR", 12'h0B8, ACCESS_WO, '0, '0});
    regs.push_back('{"LOST_STATUS", 12'h0BC, ACCESS_W1C, '0, 32'h100});
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  task automatic regs_enable_sweep(input string what);
    logic [31:0] status;
    logic [31:0] enable;
    logic [31:0] patterns[6];
    patterns = '{32'h0, 32'h1, 32'h6, 32'h8, 32'h3F0, 32'h3FF};
    reg_read(ECC_IRQ_STATUS, status);
    foreach (patterns[i]) begin
      u_apb.write(ECC_IRQ_ENABLE, patterns[i]);
      reg_read(ECC_IRQ_ENABLE, enable);
      @(negedge clk);
      irq_check_pins(status, enable, $sformatf("%s, IRQ_ENABLE %03h", what, patterns[i]));
    end
  endtask

  task automatic test_regs_access();
    reg_desc_t regs[$];
    logic [APB_ADDR_W-1:0] unmapped[$];
    logic [31:0] value;
    logic [31:0] written;
    logic [31:0] expected;
    logic [3:0] strb;
    longint unsigned start;
    addr_t line;
    int way;
    fl2_tb_req req;

    @(posedge clk);
    ecc_start();
    set_backpressure(0);
    regs_map(regs);
    unmapped = '{12'h00C, 12'h038, 12'h03C, 12'h04C, 12'h074, 12'h08C, 12'h0A4, 12'h0C0,
                 12'h400, 12'hFFC};

    // Reset values, once initialisation is done
    start = tb_cycle;
    do begin
      reg_read(OFFSET_STATUS, value);
    end while (!value[0] && tb_cycle - start < 4 * INIT_LIMIT);
    foreach (regs[i]) reg_expect(regs[i].offset, regs[i].reset, '1, {regs[i].name, " at reset"});
    foreach (unmapped[i]) reg_expect(unmapped[i], '0, '1, "unmapped offset at reset");

    // Writes: RW bits take the strobed bytes, every other kind keeps its value
    foreach (regs[i]) begin
      if (regs[i].access inside {ACCESS_WO, ACCESS_W1C}) continue;
      for (int round = 0; round < 3; round++) begin
        reg_read(regs[i].offset, value);
        written = $urandom;
        strb = (round == 0) ? 4'hF : 4'($urandom_range(1, 14));
        u_apb.write(regs[i].offset, written, strb);
        case (regs[i].access)
          ACCESS_RW: begin
            expected = ((value & ~strobe_mask(strb)) | (written & strobe_mask(strb))) &
                regs[i].mask;
          end
          ACCESS_CLEAR_ON_WRITE: expected = '0;
          default: expected = value;
        endcase
        reg_expect(regs[i].offset, expected, '1, $sformatf(
                   "%s after writing %08h with strobes %04b", regs[i].name, written, strb));
      end
      u_apb.write(regs[i].offset, regs[i].reset);
    end
    foreach (unmapped[i]) begin
      u_apb.write(unmapped[i], 32'hFFFF_FFFF);
      reg_expect(unmapped[i], '0, '1, "unmapped offset after a write");
    end

    // Write-only registers read zero, also after a write
    u_apb.write(OFFSET_COMMIT, 32'h1);
    u_apb.write(ECC_LOST_CLEAR, 32'h2);
    foreach (regs[i]) begin
      if (regs[i].access == ACCESS_WO) reg_expect(regs[i].offset, '0, '1, {regs[i].name, " read"});
    end

    // W1C: the commit above set done and its interrupt bit. A zero, or a one in a byte
    // whose strobe is low, leaves them set.
    start = tb_cycle;
    do reg_read(OFFSET_COMMIT_STATUS, value); while (!value[1] && tb_cycle - start < 2000);
    reg_expect(OFFSET_COMMIT_STATUS, 32'h2, '1, "COMMIT_STATUS after a commit");
    reg_expect(ECC_IRQ_STATUS, 32'h10, '1, "IRQ_STATUS after a commit");
    u_apb.write(ECC_IRQ_STATUS, 32'h0);
    u_apb.write(ECC_IRQ_STATUS, 32'h10, 4'b1110);
    u_apb.write(OFFSET_COMMIT_STATUS, 32'h2, 4'b1110);
    reg_expect(ECC_IRQ_STATUS, 32'h10, '1, "IRQ_STATUS after writes that must not clear");
    reg_expect(OFFSET_COMMIT_STATUS, 32'h2, '1, "COMMIT_STATUS after a write with strobe low");

    // A rejected commit sets the other maintenance bit. It does not clear done, because only
    // an accepted commit does.
    u_apb.write(OFFSET_MASK_SHADOW, 32'h0);
    u_apb.write(OFFSET_COMMIT, 32'h1);
    start = tb_cycle;
    do reg_read(OFFSET_COMMIT_STATUS, value); while (!value[2] && tb_cycle - start < 2000);
    reg_expect(OFFSET_COMMIT_STATUS, 32'h6, '1, "COMMIT_STATUS after a rejected commit");
    reg_expect(ECC_IRQ_STATUS, 32'h30, '1, "IRQ_STATUS after a rejected commit");
    u_apb.write(OFFSET_MASK_SHADOW, ALL_WAYS);

    // A corrected error and a refused request add bits 0 and 3
    line = set_line(0, 7, 32'h2_F000);
    directed_load(1, line);
    wait_quiet();
    way = ecc_resident(line, 1'b0, "corrected");
    if (way >= 0) begin
      @(negedge clk);
      ecc_flip_data(line, way, 0, 5);
      ecc_load(0, line, "read of a line with a single-bit error");
    end
    req = ace_raw_start(0, ace_read_txn(line, ARSNOOP_READ_SHARED, 2'b01, 8'd1, 3'd4, BURST_INCR));
    directed_wait(req, 4000, "ReadShared of two beats");
    wait_quiet();
    reg_expect(ECC_IRQ_STATUS, 32'h39, '1, "IRQ_STATUS with four causes");

    // Outputs follow status and enable in every combination tried
    regs_enable_sweep("four causes set");
    u_apb.write(ECC_IRQ_STATUS, 32'h10);
    reg_expect(ECC_IRQ_STATUS, 32'h29, '1, "IRQ_STATUS after clearing bit 4");
    regs_enable_sweep("three causes set");
    u_apb.write(ECC_IRQ_STATUS, 32'h3FF);
    reg_expect(ECC_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after clearing every bit");
    regs_enable_sweep("no cause set");
    u_apb.write(OFFSET_COMMIT_STATUS, 32'h6);
    reg_expect(OFFSET_COMMIT_STATUS, 32'h0, '1, "COMMIT_STATUS after clearing");
    u_apb.write(ECC_IRQ_ENABLE, 32'h0);
    errlog_clear();
    u_apb.write(ECC_UNSUPPORTED, 32'hFFFF_FFFF);
  endtask
