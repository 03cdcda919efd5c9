// Set/way and address-range clean, invalidate, and clean and invalidate, with the shadow
// memory following what each does to the data

  typedef struct {
    addr_t addr;
    int way;
    bit l2_dirty;
    bit dirty;
    l1_state_e state[NUM_CORES];
    line_data_t memory;
  } maint_line_t;

  function automatic maint_line_t maint_record(addr_t addr);
    maint_line_t record;
    record.addr = addr;
    record.way = l2_way(addr);
    record.l2_dirty = l2_dirty(addr);
    record.dirty = record.l2_dirty;
    for (int c = 0; c < NUM_CORES; c++) begin
      record.state[c] = l1_state(c, addr);
      if (record.state[c] inside {L1_UD, L1_SD}) record.dirty = 1'b1;
    end
    record.memory = u_mem.read_line(addr_line(addr));
    return record;
  endfunction

  // Lines in four states: dirty in an L1, dirty in the L2, dirty in the L2 and shared by
  // another core, and clean in two cores
  task automatic maint_populate(input addr_t lines[$]);
    foreach (lines[i]) begin
      case (i % 4)
        0: l1_store(i % NUM_CORES, lines[i], random_line(), '1);
        1: begin
          l1_store(i % NUM_CORES, lines[i], random_line(), '1);
          l1_evict(i % NUM_CORES, lines[i]);
        end
        2: begin
          l1_store(i % NUM_CORES, lines[i], random_line(), '1);
          l1_evict(i % NUM_CORES, lines[i]);
          directed_load((i + 1) % NUM_CORES, lines[i]);
        end
        default: begin
          directed_load(i % NUM_CORES, lines[i]);
          directed_load((i + 1) % NUM_CORES, lines[i]);
        end
      endcase
    end
    wait_quiet();
  endtask

  // What one operation must have done to one line, since the command at cycle since
  function automatic void maint_expect(maint_line_t prior, logic [1:0] op, bit covered,
                                       longint unsigned since, string what);
    line_addr_t line;
    logic [3:0] snoop;
    line = addr_line(prior.addr);
    if (prior.way < 0) return;
    if (!covered) begin
      tb_check(l2_way(prior.addr) == prior.way && l2_dirty(prior.addr) == prior.l2_dirty,
               $sformatf("%s: %08h outside the operation changed in the L2", what, prior.addr));
      tb_check(memory_writes_of(line, since) == 0, $sformatf(
               "%s: %08h outside the operation written to memory", what, prior.addr));
      for (int c = 0; c < NUM_CORES; c++) begin
        tb_check(l1_state(c, prior.addr) == prior.state[c], $sformatf(
                 "%s: core %0d copy of %08h outside the operation changed", what, c, prior.addr));
      end
      return;
    end

    case (op)
      MAINT_CLEAN: snoop = ACSNOOP_CLEAN_SHARED;
      MAINT_INVALIDATE: snoop = ACSNOOP_MAKE_INVALID;
      default: snoop = ACSNOOP_CLEAN_INVALID;
    endcase
    for (int c = 0; c < NUM_CORES; c++) begin
      if (prior.state[c] == L1_I) continue;
      if (snoops_to(c, line, snoop, since) > 0) begin
        scenario_hit({"L1 copy snooped with ", snoop_name(snoop)});
      end else begin
        tb_error($sformatf("%s: core %0d held %08h in %s and saw no %s snoop", what, c,
                           prior.addr, state_name(prior.state[c]), snoop_name(snoop)));
      end
      if (op != MAINT_CLEAN) begin
        tb_check(l1_state(c, prior.addr) == L1_I, $sformatf("%s: core %0d still holds %08h",
                                                             what, c, prior.addr));
      end else begin
        tb_check(!(l1_state(c, prior.addr) inside {L1_UD, L1_SD}), $sformatf(
                 "%s: core %0d holds %08h dirty after a clean", what, c, prior.addr));
      end
    end

    if (op == MAINT_INVALIDATE) begin
      tb_check(memory_writes_of(line, since) == 0, $sformatf(
               "%s: %08h written to memory by an invalidate", what, prior.addr));
      tb_check(u_mem.read_line(line) == prior.memory, $sformatf(
               "%s: memory of %08h changed under an invalidate", what, prior.addr));
      if (prior.dirty && prior.memory != shadow.value[line]) begin
        scenario_hit("dirty data dropped by an invalidate");
      end
      adopt_memory(prior.addr);
    end else begin
      expect_memory_current(prior.addr, what);
      if (prior.dirty) begin
        tb_check(memory_writes_of(line, since) == 1, $sformatf(
                 "%s: dirty %08h written %0d times, once expected", what, prior.addr,
                 memory_writes_of(line, since)));
      end else begin
        tb_check(memory_writes_of(line, since) == 0, $sformatf(
                 "%s: clean %08h written to memory", what, prior.addr));
      end
    end
    if (op == MAINT_CLEAN) begin
      tb_check(l2_way(prior.addr) == prior.way && !l2_dirty(prior.addr), $sformatf(
               "%s: %08h in way %0d %0s after a clean, way %0d clean expected", what,
               prior.addr, l2_way(prior.addr), l2_dirty(prior.addr) ? "dirty" : "clean",
               prior.way));
    end else begin
      tb_check(l2_way(prior.addr) < 0, $sformatf("%s: %08h still valid in the L2", what,
                                                  prior.addr));
    end
  endfunction

  task automatic maint_run(input logic [1:0] op, input bit range, input logic [31:0] setway,
                           input addr_t first, input addr_t last, input int unsigned limit,
                           output longint unsigned since, output bit busy_seen);
    logic [31:0] status;
    maint_start(op, range, setway, first, last);
    since = apb_write_cycle[REG_MAINT_CMD];
    maint_finish(limit, 1'b0, status, busy_seen);
  endtask

  function automatic string maint_name(logic [1:0] op);
    case (op)
      MAINT_CLEAN: return "clean";
      MAINT_INVALIDATE: return "invalidate";
      default: return "clean and invalidate";
    endcase
  endfunction

  task automatic test_maint_ops();
    addr_t lines[$];
    maint_line_t prior[$];
    logic [1:0] op;
    longint unsigned since;
    bit busy_seen;
    int unsigned first;
    int unsigned last;
    fl2_tb_req reqs[$];
    addr_t base;
    bit covered;

    reconfig_setup();
    set_backpressure(1);

    // One entry at a time: each operation on a line of each state
    for (int k = 0; k < 3; k++) begin
      op = 2'(k + 1);
      lines.delete();
      for (int i = 0; i < 8; i++) lines.push_back(set_line(i, 16 + i / NUM_BANKS, 32'h4000 + 16 * k + i));
      maint_populate(lines);
      for (int i = 0; i < 4; i++) begin
        prior.delete();
        foreach (lines[j]) prior.push_back(maint_record(lines[j]));
        tb_check(prior[i].way >= 0, $sformatf("setup: %08h not in the L2", lines[i]));
        maint_run(op, 1'b0, setway_value(addr_bank(lines[i]), addr_set(lines[i]), prior[i].way),
                  '0, '0, 2000, since, busy_seen);
        foreach (prior[j]) begin
          maint_expect(prior[j], op, j == i, since, $sformatf("set/way %s", maint_name(op)));
        end
      end

      // The emptied entry is walked too and nothing happens
      if (op != MAINT_CLEAN) begin
        prior.delete();
        foreach (lines[j]) prior.push_back(maint_record(lines[j]));
        maint_run(op, 1'b0, setway_value(addr_bank(lines[0]), addr_set(lines[0]), 0), '0, '0,
                  2000, since, busy_seen);
        foreach (prior[j]) maint_expect(prior[j], op, 1'b0, since, "set/way on an empty entry");
      end
      reqs.delete();
      foreach (lines[j]) reqs.push_back(l1_request((j + 1) % NUM_CORES, REQ_LOAD, lines[j]));
      directed_wait_all(reqs, 10000, "reads after the set/way operations");
    end

    // Address ranges over consecutive lines, with lines left out on both sides
    for (int k = 0; k < 3; k++) begin
      op = 2'(k + 1);
      base = 32'h0100_0000 + 32'h1_0000 * k;
      lines.delete();
      for (int i = 0; i < 24; i++) lines.push_back(base + addr_t'(LINE_BYTES * i));
      maint_populate(lines);
      first = 3 + k;
      last = 18 - k;
      prior.delete();
      foreach (lines[j]) prior.push_back(maint_record(lines[j]));
      maint_run(op, 1'b1, '0, lines[first] + 5, lines[last] + 9, 5000, since, busy_seen);
      foreach (prior[j]) begin
        covered = j >= first && j <= last;
        maint_expect(prior[j], op, covered, since, $sformatf("range %s", maint_name(op)));
      end
      reqs.delete();
      foreach (lines[j]) reqs.push_back(l1_request(j % NUM_CORES, REQ_LOAD, lines[j]));
      directed_wait_all(reqs, 10000, "reads after the range operations");
    end

    // Every set and way, and a range larger than the cache
    lines.delete();
    for (int i = 0; i < 16; i++) lines.push_back(set_line(i, 40 + i / NUM_BANKS, 32'h4800 + i));
    maint_populate(lines);
    prior.delete();
    foreach (lines[j]) prior.push_back(maint_record(lines[j]));
    maint_run(MAINT_CLEAN, 1'b0, 32'h8000_0000, '0, '0, 40000, since, busy_seen);
    tb_check(busy_seen, "MAINT_STATUS never showed busy during a walk of the whole cache");
    foreach (prior[j]) maint_expect(prior[j], MAINT_CLEAN, 1'b1, since, "clean of every entry");

    reqs.delete();
    foreach (lines[j]) reqs.push_back(l1_request(j % NUM_CORES, REQ_STORE, lines[j], random_line(), '1));
    directed_wait_all(reqs, 10000, "stores after the clean of every entry");
    wait_quiet();
    prior.delete();
    foreach (lines[j]) prior.push_back(maint_record(lines[j]));
    maint_run(MAINT_CLEAN_INVALIDATE, 1'b1, '0, 32'h0000_0000, 32'hFFFF_FFC0, 40000, since,
              busy_seen);
    tb_check(busy_seen, "MAINT_STATUS never showed busy for a range larger than the cache");
    foreach (prior[j]) begin
      maint_expect(prior[j], MAINT_CLEAN_INVALIDATE, 1'b1, since, "range larger than the cache");
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      tb_check(lines_in_way(w, 1'b1) == 0, $sformatf(
               "way %0d holds lines after a clean and invalidate of the whole address space", w));
    end
    scenario_require("dirty data dropped by an invalidate", 3);
    scenario_require("L1 copy snooped with CleanShared", 4);
    scenario_require("L1 copy snooped with MakeInvalid", 4);
    scenario_require("L1 copy snooped with CleanInvalid", 4);
  endtask
