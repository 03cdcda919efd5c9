// Clocking of the L1 models, coherence and inclusion checks, watchdog

  // Port sampling
  function automatic ace_s2m_t sample_core(int c);
    ace_s2m_t sampled;
    sampled.arready = ace_arready[c];
    sampled.rvalid = ace_rvalid[c];
    sampled.rid = ace_rid[c];
    sampled.rdata = ace_rdata[c];
    sampled.rresp = ace_rresp[c];
    sampled.rlast = ace_rlast[c];
    sampled.awready = ace_awready[c];
    sampled.wready = ace_wready[c];
    sampled.bvalid = ace_bvalid[c];
    sampled.bid = ace_bid[c];
    sampled.bresp = ace_bresp[c];
    sampled.acvalid = ace_acvalid[c];
    sampled.acaddr = ace_acaddr[c];
    sampled.acsnoop = ace_acsnoop[c];
    sampled.crready = ace_crready[c];
    sampled.cdready = ace_cdready[c];
    return sampled;
  endfunction

  // L1 models, sampled and driven on the rising edge
  always @(posedge clk) begin
    ace_s2m_t sampled;
    tb_cycle++;
    if (!rst_n) begin
      // A request made in the step that releases reset is kept for the next edge
      for (int c = 0; c < NUM_CORES; c++) begin
        if (reset_seen) l1[c].check_reset(sample_core(c));
        if (in_reset) l1[c].reset();
      end
      reset_seen = 1'b1;
      cycles_since_reset = 0;
      traffic_since_reset = 1'b0;
      reset_progress = tb_cycle;
    end else begin
      reset_seen = 1'b0;
      cycles_since_reset++;
      while (shadow.unknown.size() > 0) touch_line(shadow.unknown.pop_front());
      for (int c = 0; c < NUM_CORES; c++) begin
        sampled = sample_core(c);
        if (cycles_since_reset < SETS_PER_BANK) l1[c].check_reset(sampled);
        if (cycles_since_reset == SETS_PER_BANK + 4 && !traffic_since_reset &&
            !(sampled.arready && sampled.awready)) begin
          tb_error($sformatf("core %0d: ARREADY/AWREADY still low %0d cycles after reset",
                             c, cycles_since_reset));
        end
        l1[c].tick(sampled);
      end
      check_coherence();
      check_cleans();
    end

    for (int c = 0; c < NUM_CORES; c++) begin
      if (l1[c].out.arvalid || l1[c].out.awvalid) traffic_since_reset = 1'b1;
      ace_arvalid[c] <= l1[c].out.arvalid;
      ace_arid[c] <= l1[c].out.arid;
      ace_araddr[c] <= l1[c].out.araddr;
      ace_arlen[c] <= l1[c].out.arlen;
      ace_arsize[c] <= l1[c].out.arsize;
      ace_arburst[c] <= l1[c].out.arburst;
      ace_arlock[c] <= l1[c].out.arlock;
      ace_arcache[c] <= 4'b0011;
      ace_arprot[c] <= 3'b000;
      ace_arsnoop[c] <= l1[c].out.arsnoop;
      ace_ardomain[c] <= l1[c].out.ardomain;
      ace_arbar[c] <= l1[c].out.arbar;
      ace_rready[c] <= l1[c].out.rready;
      ace_rack[c] <= l1[c].out.rack;
      ace_awvalid[c] <= l1[c].out.awvalid;
      ace_awid[c] <= l1[c].out.awid;
      ace_awaddr[c] <= l1[c].out.awaddr;
      ace_awlen[c] <= l1[c].out.awlen;
      ace_awsize[c] <= l1[c].out.awsize;
      ace_awburst[c] <= l1[c].out.awburst;
      ace_awlock[c] <= l1[c].out.awlock;
      ace_awcache[c] <= 4'b0011;
      ace_awprot[c] <= 3'b000;
      ace_awsnoop[c] <= l1[c].out.awsnoop;
      ace_awdomain[c] <= l1[c].out.awdomain;
      ace_awbar[c] <= l1[c].out.awbar;
      ace_wvalid[c] <= l1[c].out.wvalid;
      ace_wdata[c] <= l1[c].out.wdata;
      ace_wstrb[c] <= l1[c].out.wstrb;
      ace_wlast[c] <= l1[c].out.wlast;
      ace_bready[c] <= l1[c].out.bready;
      ace_wack[c] <= l1[c].out.wack;
      ace_acready[c] <= l1[c].out.acready;
      ace_crvalid[c] <= l1[c].out.crvalid;
      ace_crresp[c] <= l1[c].out.crresp;
      ace_cdvalid[c] <= l1[c].out.cdvalid;
      ace_cddata[c] <= l1[c].out.cddata;
      ace_cdlast[c] <= l1[c].out.cdlast;
    end
  end

  // Single writer, multiple readers, on every line whose L1 state changed this cycle.
  // States only change inside tick(), so this covers every cycle.
  bit inclusion_pending[line_addr_t];

  function automatic void check_coherence();
    line_addr_t line;
    while (1) begin
      bit any;
      any = 1'b0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (l1[c].changed.size() > 0) begin
          line = l1[c].changed.pop_front();
          check_single_writer(line);
          inclusion_pending[line] = 1'b1;
          any = 1'b1;
        end
      end
      if (!any) break;
    end
  endfunction

  function automatic void check_single_writer(line_addr_t line);
    int unsigned holders;
    int unsigned unique_count;
    int unsigned dirty_count;
    string states;
    l1_state_e current;
    holders = 0;
    unique_count = 0;
    dirty_count = 0;
    states = "";
    for (int c = 0; c < NUM_CORES; c++) begin
      current = l1[c].get_state(line);
      states = {states, " ", state_name(current)};
      if (current != L1_I) holders++;
      if (current inside {L1_UC, L1_UD}) unique_count++;
      if (current inside {L1_UD, L1_SD}) dirty_count++;
    end
    if ((unique_count > 0 && holders > 1) || dirty_count > 1) begin
      tb_error($sformatf("single writer broken on line %08h, L1 states%s", line_base(line),
                         states));
    end
  endfunction

  // Memory must be up to date when CleanShared or CleanInvalid completes
  function automatic void check_cleans();
    fl2_tb_txn txn;
    for (int c = 0; c < NUM_CORES; c++) begin
      while (l1[c].cleaned.size() > 0) begin
        txn = l1[c].cleaned.pop_front();
        if (u_mem.line_lost(txn.line)) continue;
        shadow.memory_check(txn.line, txn.start_version, u_mem.read_line(txn.line),
                            $sformatf("core %0d %s", c, txn_name(txn.kind)));
      end
    end
  endfunction

  // Tag array through the back door. Entries are corrected with the SECDED code first, so
  // a test may flip tag bits while the inclusion check runs.
  logic [TAG_CHECK_W-1:0] tag_columns[TAG_ENTRY_W];

  function automatic void build_tag_columns();
    int unsigned index;
    index = 0;
    for (int weight = 3; weight <= TAG_CHECK_W; weight += 2) begin
      for (int unsigned value = 0; value < (1 << TAG_CHECK_W); value++) begin
        if ($countones(value) == weight && index < TAG_ENTRY_W) begin
          tag_columns[index] = TAG_CHECK_W'(value);
          index++;
        end
      end
    end
  endfunction

  function automatic bit decode_tag_code(logic [TAG_CODE_W-1:0] code, output tag_entry_t entry);
    logic [TAG_ENTRY_W-1:0] bits;
    logic [TAG_CHECK_W-1:0] check;
    logic [TAG_CHECK_W-1:0] syndrome;
    bits = code[TAG_ENTRY_W-1:0];
    check = '0;
    for (int i = 0; i < TAG_ENTRY_W; i++) if (bits[i]) check ^= tag_columns[i];
    syndrome = check ^ code[TAG_CODE_W-1:TAG_ENTRY_W];
    entry = tag_entry_t'(bits);
    if (syndrome == '0 || $countones(syndrome) == 1) return 1'b1;
    for (int i = 0; i < TAG_ENTRY_W; i++) begin
      if (syndrome == tag_columns[i]) begin
        bits[i] = ~bits[i];
        entry = tag_entry_t'(bits);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Data words through the back door, corrected like tag entries
  logic [WORD_CHECK_W-1:0] data_columns[WORD_W];

  function automatic void build_data_columns();
    int unsigned index;
    index = 0;
    for (int weight = 3; weight <= WORD_CHECK_W; weight += 2) begin
      for (int unsigned value = 0; value < (1 << WORD_CHECK_W); value++) begin
        if ($countones(value) == weight && index < WORD_W) begin
          data_columns[index] = WORD_CHECK_W'(value);
          index++;
        end
      end
    end
  endfunction

  function automatic bit decode_data_word(logic [WORD_W-1:0] word, logic [WORD_CHECK_W-1:0] stored,
                                          output logic [WORD_W-1:0] corrected);
    logic [WORD_CHECK_W-1:0] syndrome;
    syndrome = stored;
    for (int i = 0; i < WORD_W; i++) if (word[i]) syndrome ^= data_columns[i];
    corrected = word;
    if (syndrome == '0 || $countones(syndrome) == 1) return 1'b1;
    for (int i = 0; i < WORD_W; i++) begin
      if (syndrome == data_columns[i]) begin
        corrected[i] = ~corrected[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic string data_ram_path(int unsigned bank);
    return $sformatf("fl2_tb.u_dut.gen_bank[%0d].u_bank.u_array_ctrl.u_data_ram", bank);
  endfunction

  // With nothing in flight, the L2 copy of a line that no L1 holds dirty is the latest
  // value, and a line the L2 holds clean is also what memory holds
  function automatic void check_l2_contents(string when);
    fl2_sram_backdoor_pkg::bd_row_t row;
    tag_entry_t entry;
    int way;
    bit dirty_above;
    line_data_t copy;
    line_data_t memory;
    line_strb_t readable;
    line_data_t cmask;
    logic [WORD_W-1:0] word;
    int unsigned checked;
    checked = 0;
    foreach (shadow.value[line]) begin
      if (!l2_lookup(line_base(line), entry, way) || shadow.pending(line)) continue;
      dirty_above = 1'b0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (l1[c].get_state(line) inside {L1_UD, L1_SD}) dirty_above = 1'b1;
      end
      if (dirty_above) continue;
      row = fl2_sram_backdoor_pkg::bd_read_row(data_ram_path(int'(addr_bank(line_base(line)))),
                                               int'(addr_set(line_base(line))) * NUM_WAYS + way);
      readable = shadow.defined[line];
      for (int i = 0; i < WORDS_PER_LINE; i++) begin
        if (decode_data_word(row[WORD_W*i+:WORD_W], row[LINE_W+WORD_CHECK_W*i+:WORD_CHECK_W],
                             word)) begin
          copy[WORD_W*i+:WORD_W] = word;
        end else begin
          readable &= ~(line_strb_t'(8'hFF) << (8 * i));
        end
      end
      cmask = strb_to_mask(readable);
      checked++;
      if ((copy & cmask) != (shadow.value[line] & cmask)) begin
        tb_error($sformatf("%s: L2 copy of line %08h (way %0d, %0s) differs from the latest value",
                           when, line_base(line), way, entry.dirty ? "dirty" : "clean"));
      end else if (!entry.dirty && !u_mem.line_lost(line)) begin
        memory = u_mem.read_line(line);
        if ((memory & cmask) != (shadow.value[line] & cmask)) begin
          tb_error($sformatf("%s: line %08h is clean in the L2 (way %0d) but memory is stale",
                             when, line_base(line), way));
        end
      end
    end
    $display("%s: %0d L2 lines compared with the shadow memory", when, checked);
  endfunction

  function automatic string tag_ram_path(int unsigned bank);
    return $sformatf("fl2_tb.u_dut.gen_bank[%0d].u_bank.u_array_ctrl.u_tag_ram", bank);
  endfunction

  // Finds the valid L2 entry of a line; two valid entries with one tag are an error
  function automatic bit l2_lookup(addr_t addr, output tag_entry_t entry, output int way);
    fl2_sram_backdoor_pkg::bd_row_t row;
    tag_entry_t candidate;
    int unsigned hits;
    row = fl2_sram_backdoor_pkg::bd_read_row(tag_ram_path(int'(addr_bank(addr))),
                                             int'(addr_set(addr)));
    hits = 0;
    way = -1;
    entry = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (!decode_tag_code(row[w*TAG_CODE_W+:TAG_CODE_W], candidate)) continue;
      if (candidate.valid && candidate.tag == addr_tag(addr)) begin
        hits++;
        if (hits == 1) begin
          entry = candidate;
          way = w;
        end
      end
    end
    if (hits > 1) tb_error($sformatf("line %08h valid in %0d ways of the L2", addr, hits));
    return hits > 0;
  endfunction

  // Every line an L1 holds is valid in the L2 with the core's holder bit, and a core that
  // holds it UC, UD or SD is the recorded owner
  function automatic void check_inclusion(line_addr_t line);
    tag_entry_t entry;
    int way;
    bit found;
    bit looked;
    l1_state_e current;
    looked = 1'b0;
    found = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      current = l1[c].get_state(line);
      if (current == L1_I) continue;
      if (!looked) begin
        found = l2_lookup(line_base(line), entry, way);
        looked = 1'b1;
      end
      if (!found) begin
        tb_error($sformatf("inclusion: core %0d holds line %08h in %s, not valid in the L2", c,
                           line_base(line), state_name(current)));
      end else if (!entry.holders[c]) begin
        tb_error($sformatf("inclusion: core %0d holds line %08h in %s, L2 way %0d holders %b",
                           c, line_base(line), state_name(current), way, entry.holders));
      end else if (current inside {L1_UC, L1_UD, L1_SD} &&
                   !(entry.owner_valid && int'(entry.owner) == c)) begin
        tb_error($sformatf("owner: core %0d holds line %08h in %s, L2 way %0d owner %0s%0d", c,
                           line_base(line), state_name(current), way,
                           entry.owner_valid ? "" : "none, last ", entry.owner));
      end
    end
  endfunction

  // Tag rows as last written. Every write is compared with the row it replaced, and the
  // lines of the entries it changed are checked at once, so inclusion is checked in every
  // cycle in which either side changes.
  fl2_sram_backdoor_pkg::bd_row_t tag_image[NUM_BANKS][SETS_PER_BANK];
  bit tag_image_valid[NUM_BANKS][SETS_PER_BANK];
  int unsigned tag_bank_of[string];
  bit tag_watch_set = 1'b0;
  longint unsigned tag_rows_checked = 0;

  // Without FL2_SRAM_BACKDOOR the wrappers do not describe themselves, so the tag and data
  // arrays are described from the specification's row formats. Both are macros.
  function automatic void watch_tag_rows();
`ifndef FL2_SRAM_BACKDOOR
    for (int b = 0; b < NUM_BANKS; b++) begin
      fl2_sram_backdoor_pkg::bd_describe(tag_ram_path(b), SETS_PER_BANK, NUM_WAYS * TAG_CODE_W);
      fl2_sram_backdoor_pkg::bd_describe(data_ram_path(b), SETS_PER_BANK * NUM_WAYS,
                                         LINE_W + WORDS_PER_LINE * WORD_CHECK_W);
    end
`endif
    for (int b = 0; b < NUM_BANKS; b++) begin
      tag_bank_of[tag_ram_path(b)] = b;
      fl2_sram_backdoor_pkg::bd_watch_writes(tag_ram_path(b));
    end
    tag_watch_set = 1'b1;
  endfunction

  function automatic line_addr_t entry_line(int unsigned bank, int unsigned set,
                                            tag_entry_t entry);
    return addr_line(make_addr(bank, set, int'(entry.tag)));
  endfunction

  function automatic void collect_tag_writes(ref bit lines[line_addr_t]);
    fl2_sram_backdoor_pkg::bd_written_t written;
    fl2_sram_backdoor_pkg::bd_row_t row;
    logic [TAG_CODE_W-1:0] old_code;
    logic [TAG_CODE_W-1:0] new_code;
    tag_entry_t entry;
    bit seen[int unsigned];
    int unsigned bank;
    int unsigned set;

    while (fl2_sram_backdoor_pkg::bd_written.size() > 0) begin
      written = fl2_sram_backdoor_pkg::bd_written.pop_front();
      if (!tag_bank_of.exists(written.path)) continue;
      bank = tag_bank_of[written.path];
      set = written.row;
      if (seen.exists(bank * SETS_PER_BANK + set)) continue;
      seen[bank*SETS_PER_BANK+set] = 1'b1;
      row = fl2_sram_backdoor_pkg::bd_read_row(written.path, set);
      for (int w = 0; w < NUM_WAYS; w++) begin
        old_code = tag_image[bank][set][w*TAG_CODE_W+:TAG_CODE_W];
        new_code = row[w*TAG_CODE_W+:TAG_CODE_W];
        if (tag_image_valid[bank][set] && old_code == new_code) continue;
        if (tag_image_valid[bank][set] && decode_tag_code(old_code, entry) && entry.valid) begin
          lines[entry_line(bank, set, entry)] = 1'b1;
        end
        if (decode_tag_code(new_code, entry) && entry.valid) begin
          lines[entry_line(bank, set, entry)] = 1'b1;
        end
        tag_entry_written(bank, set, w, tag_image_valid[bank][set], old_code, new_code);
      end
      tag_image[bank][set] = row;
      tag_image_valid[bank][set] = 1'b1;
      tag_rows_checked++;
    end
  endfunction

  // Between edges the arrays are settled. An optional sweep of every held line every
  // sweep_interval cycles stays available for debugging.
  always @(negedge clk) begin
    line_addr_t line;
    bit written_lines[line_addr_t];
    if (!tag_watch_set) watch_tag_rows();
    collect_tag_writes(written_lines);
    if (rst_n && !in_reset && inclusion_check && !test_finished) begin
      foreach (inclusion_pending[line]) check_inclusion(line);
      foreach (written_lines[line]) if (!inclusion_pending.exists(line)) check_inclusion(line);
      inclusion_pending.delete();
      if (sweep_interval > 0 && tb_cycle % sweep_interval == 0) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          foreach (l1[c].state[line]) begin
            if (l1[c].state[line] != L1_I) check_inclusion(line);
          end
        end
      end
    end else begin
      inclusion_pending.delete();
    end
  end

  // Watchdog: a cycle limit per test, and a limit on cycles without any completed
  // transaction or request while work is outstanding
  function automatic void dump_outstanding();
    for (int c = 0; c < NUM_CORES; c++) l1[c].dump();
    $display("memory: %0d transactions in flight", u_mem.outstanding());
  endfunction

  // Watchdog: a cycle limit per test, a limit on cycles without any completed
  // transaction or request while work is outstanding, and a limit on the age of every
  // transaction (checked every 64 cycles)
  always @(posedge clk) begin
    longint unsigned last;
    longint unsigned oldest;
    bit busy;
    string reason;
    if (!test_finished) begin
      last = reset_progress;
      oldest = tb_cycle;
      busy = 1'b0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (l1[c].last_progress > last) last = l1[c].last_progress;
        if (!l1[c].idle()) busy = 1'b1;
        if (tb_cycle % 64 == 0) begin
          foreach (l1[c].busy[line]) begin
            if (l1[c].busy[line].start_cycle < oldest) oldest = l1[c].busy[line].start_cycle;
          end
        end
      end
      reason = "";
      if (tb_cycle >= max_cycles) begin
        reason = $sformatf("cycle limit of %0d reached", max_cycles);
      end else if (busy && tb_cycle - last > idle_limit) begin
        reason = $sformatf("no progress for %0d cycles", idle_limit);
      end else if (tb_cycle - oldest > age_limit) begin
        reason = $sformatf("a transaction started %0d cycles ago", tb_cycle - oldest);
      end
      if (reason != "") begin
        tb_error({"watchdog: ", reason});
        dump_outstanding();
        finish_test(reason);
      end
    end
  end
