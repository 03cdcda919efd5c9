// Retirements, recommissions, commits and maintenance commands that must be refused

  task automatic test_retire_rejected();
    way_mask_t masks[NUM_CORES];
    logic [31:0] value;
    logic [31:0] status;
    longint unsigned cycles;
    bit busy_seen;
    addr_t addr;
    int unsigned only;
    int unsigned other;

    reconfig_setup();
    set_backpressure(0);
    only = 3;
    other = 6;

    // Core 0 may use one way, so retiring it would leave core 0 with none
    foreach (masks[c]) masks[c] = '1;
    masks[0] = way_bit(only);
    commit_now(masks);
    u_apb.write(REG_IRQ_ENABLE, 32'(1) << IRQ_RETIRE_REJECTED);
    irq_maint_cycles = 0;
    retire_start(only);
    retire_finish(200, 1'b1, status, cycles);
    reg_expect(REG_RETIRED, 32'h0, '1, "RETIRED after a rejected retirement");
    tb_check(irq_maint, "irq_maint low with the rejection bit set and enabled");
    tb_check(irq_maint_cycles > 0, "irq_maint never rose for the rejected retirement");
    u_apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_RETIRE_REJECTED);
    @(posedge clk);
    @(posedge clk);
    tb_check(!irq_maint, "irq_maint still high after IRQ_STATUS was cleared");
    u_apb.write(REG_IRQ_ENABLE, 32'h0);
    if (status[PROGRESS_REJECTED]) scenario_hit("retirement of a core's last way rejected");

    // The way stays in use for core 0
    addr = set_line(0, 9, 32'hD000);
    directed_load(0, addr);
    tb_check(l2_way(addr) == int'(only), $sformatf("%08h in way %0d, core 0 may only use way %0d",
                                                   addr, l2_way(addr), only));

    // A second retirement while one runs, a recommission during it, and maintenance during
    // it are refused, and the running one still completes
    retire_start(other);
    u_apb.write(REG_RETIRE, 32'(only == 0 ? 1 : 0));
    reg_read(REG_RETIRE_STATUS, value);
    tb_check(value[PROGRESS_REJECTED], $sformatf(
             "RETIRE written during a retirement, RETIRE_STATUS %08h shows no rejection", value));
    u_apb.write(REG_RETIRE_STATUS, 32'(1) << PROGRESS_REJECTED);
    u_apb.write(REG_RECOMMISSION, 32'(other));
    reg_read(REG_RETIRE_STATUS, value);
    tb_check(value[PROGRESS_REJECTED], $sformatf(
             "RECOMMISSION during a retirement, RETIRE_STATUS %08h shows no rejection", value));
    u_apb.write(REG_RETIRE_STATUS, 32'(1) << PROGRESS_REJECTED);
    maint_start(MAINT_CLEAN, 1'b0, setway_value(0, 0, 0), '0, '0);
    maint_finish(200, 1'b1, status, busy_seen);
    u_apb.write(REG_IRQ_STATUS, (32'(1) << IRQ_RETIRE_REJECTED) | (32'(1) << IRQ_MAINT_REJECTED));
    retire_finish(20000, 1'b0, status, cycles);
    reg_expect(REG_RETIRED, 32'(way_bit(other)), '1, "RETIRED after the retirement");

    // A retired way cannot be retired again, and a commit that leaves a core only a
    // retired way is refused
    retire_start(other);
    retire_finish(200, 1'b1, status, cycles);
    masks[1] = way_bit(other);
    commit_start(masks);
    commit_finish(masks, 1'b1, 500, status);
    reg_expect(REG_IRQ_STATUS, 32'(1) << IRQ_COMMIT_REJECTED, 32'(1) << IRQ_COMMIT_REJECTED,
               "IRQ_STATUS after a rejected commit");
    masks[1] = '1;

    // Recommissioning a way that is not retired is refused, the retired one comes back
    recommission(only, 1'b1);
    recommission(other, 1'b0);

    // Maintenance commands with operation 0, or with the range reversed
    maint_start(2'd0, 1'b0, setway_value(0, 0, 0), '0, '0);
    maint_finish(200, 1'b1, status, busy_seen);
    maint_start(MAINT_CLEAN, 1'b1, '0, 32'h0000_4000, 32'h0000_3FC0);
    maint_finish(200, 1'b1, status, busy_seen);
    commit_every_way();
  endtask
