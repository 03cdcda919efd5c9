// Replay of the race cases in tests/cases
//
// A request line is "<core> <op> <line> [<value>]". Lines 0 and 1 are two addresses in one
// set, and a value is a hex byte written to every byte of the line. Each request is issued
// once the one before it was taken by the block (or finished inside the L1), and waits for
// the same core's earlier request to its line. A clean copy is dropped before ReadShared
// or ReadUnique is sent again, and an ACE operation that the L1's state still does not
// allow is skipped and noted. The other lines are:
//
//   wait <cycles>
//   snoopdelay <core> <cycles>        AC to CR; the answer is decided at the CR unless an
//                                     Evict needs it earlier
//   snoopkeep <core> <percent>        clean copies kept on a snoop that allows it
//   snoopdata <core> <percent>        clean copies sent as CD data
//   snoopunique <core> <percent>      unique copies kept unique on CleanShared
//   await <core> <snoop> <line>       until the core has such a snoop waiting for its CR
//   awaitcr <core> <snoop> <line>     until the core has given the CR of such a snoop
//   decide <core> <line>              the core's waiting snoops of the line are decided
//                                     now, keeping a copy where the snoop allows
//   ids <core> <id>                   one ARID and AWID for every transaction of the core
//   mask <core>|all <hex>             allocation mask, committed through the APB host
//   expect <core> <snoop> <line> [during=<transaction>] [answer=<bits>]
//
// An expect line passes if the core answered at least one such snoop, while its own
// transaction of the line was outstanding between the AC and the CR if during= is given
// (a WriteBack or WriteClean only once on AW), and with exactly the CR bits
// DataTransfer, PassDirty and IsShared listed in answer= (joined by '+', or "none").
// Every case file needs one, so a replay that misses its race fails, and an await that
// times out fails it too. '#' starts a comment.

  typedef struct {
    int number;
    int core;
    string snoop;
    int unsigned line;
    string during;
    bit answer_given;
    logic [4:0] answer;
  } case_expect_t;

  // Words of a line; $sscanf cannot tell how many fields a short line had
  function automatic void split_words(string text, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] inside {" ", "\t", "\n", "\r"}) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(text[i])};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic addr_t case_address(int unsigned line);
    return make_addr(0, 9, 32'h101 + 32'h101 * line);
  endfunction

  task automatic case_request(input int core, input string op, input addr_t addr,
                              input bit has_value, input logic [7:0] value,
                              output fl2_tb_req req);
    line_data_t data;
    l1_state_e current;
    data = {LINE_BYTES{value}};
    current = l1_state(core, addr);
    req = null;
    case (op)
      "Load": req = l1_request(core, REQ_LOAD, addr);
      "Store": req = l1_request(core, REQ_STORE, addr, data, '1);
      "Drop": req = l1_request(core, REQ_DROP, addr);
      "ReadShared", "ReadUnique": begin
        if (current == L1_UC || (current == L1_SC && op == "ReadShared")) begin
          l1_wait(l1_request(core, REQ_DROP, addr));
          current = l1_state(core, addr);
        end
        if (current == L1_I && op == "ReadShared") req = l1_request(core, REQ_LOAD, addr);
        if (current inside {L1_I, L1_SC} && op == "ReadUnique") begin
          req = l1_request(core, REQ_UPGRADE, addr);
          req.read_unique = 1'b1;
        end
      end
      "CleanUnique": begin
        if (current inside {L1_SC, L1_SD}) req = l1_request(core, REQ_UPGRADE, addr);
      end
      "MakeUnique": begin
        req = l1_request(core, REQ_STORE, addr, data, '1);
        req.via_make_unique = 1'b1;
      end
      "ReadNoSnoop": req = l1_request(core, REQ_READ_NOSNOOP, addr);
      "WriteNoSnoop": req = l1_request(core, REQ_WRITE_NOSNOOP, addr, data, '1);
      "WriteBack", "WriteClean": begin
        if (has_value && current inside {L1_UC, L1_UD}) begin
          l1_wait(l1_request(core, REQ_STORE, addr, data, '1));
          current = l1_state(core, addr);
        end
        if (current inside {L1_UD, L1_SD}) begin
          req = l1_request(core, op == "WriteBack" ? REQ_EVICT : REQ_CLEAN, addr);
        end
      end
      "Evict": begin
        // A dirty copy waits a while for the snoop it races, answers it at once and keeps
        // a clean copy to evict
        for (int i = 0; i < 100 && current inside {L1_UD, L1_SD} &&
             !l1[core].snoop_undecided(addr_line(addr)); i++) begin
          @(posedge clk);
          current = l1_state(core, addr);
        end
        if (current inside {L1_UD, L1_SD} && l1[core].snoop_undecided(addr_line(addr))) begin
          l1[core].decide_now(addr_line(addr), 1'b1);
          current = l1_state(core, addr);
        end
        if (current inside {L1_UC, L1_SC}) req = l1_request(core, REQ_EVICT, addr);
      end
      "CleanShared": req = l1_request(core, REQ_CLEAN_SHARED, addr);
      "CleanInvalid": req = l1_request(core, REQ_CLEAN_INVALID, addr);
      "MakeInvalid": req = l1_request(core, REQ_MAKE_INVALID, addr);
      default: tb_error($sformatf("case: unknown operation '%s'", op));
    endcase
    if (req == null && op != "") begin
      tb_note($sformatf("case: core %0d %s of line %08h skipped, L1 state %s", core, op, addr,
                        state_name(current)));
    end
  endtask

  function automatic bit parse_answer(string text, output logic [4:0] answer);
    string flag;
    answer = '0;
    if (text == "none") return 1'b1;
    text = {text, "+"};
    flag = "";
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] != "+") begin
        flag = {flag, string'(text[i])};
        continue;
      end
      case (flag)
        "DataTransfer": answer[CR_DATA_TRANSFER] = 1'b1;
        "PassDirty": answer[CR_PASS_DIRTY] = 1'b1;
        "IsShared": answer[CR_IS_SHARED] = 1'b1;
        default: return 1'b0;
      endcase
      flag = "";
    end
    return 1'b1;
  endfunction

  function automatic bit parse_expect(string words[$], int number, output case_expect_t expect_line);
    expect_line.number = number;
    expect_line.core = words[1].atoi();
    expect_line.snoop = words[2];
    expect_line.line = words[3].atoi();
    expect_line.during = "";
    expect_line.answer_given = 1'b0;
    expect_line.answer = '0;
    if (expect_line.core < 0 || expect_line.core >= NUM_CORES || expect_line.line > 1) return 1'b0;
    if (!(words[2] inside {"ReadShared", "CleanShared", "CleanInvalid", "MakeInvalid"})) begin
      return 1'b0;
    end
    for (int i = 4; i < words.size(); i++) begin
      if (words[i].len() > 7 && words[i].substr(0, 6) == "during=") begin
        expect_line.during = words[i].substr(7, words[i].len() - 1);
      end else if (words[i].len() > 7 && words[i].substr(0, 6) == "answer=") begin
        expect_line.answer_given = 1'b1;
        if (!parse_answer(words[i].substr(7, words[i].len() - 1), expect_line.answer)) return 1'b0;
      end else begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  localparam logic [4:0] ANSWER_BITS = (5'd1 << CR_DATA_TRANSFER) | (5'd1 << CR_PASS_DIRTY) |
      (5'd1 << CR_IS_SHARED);

  function automatic void check_expect(case_expect_t expect_line);
    snoop_record_t record;
    line_addr_t line;
    int unsigned matched;
    int unsigned same_snoop;
    line = addr_line(case_address(expect_line.line));
    matched = 0;
    same_snoop = 0;
    foreach (l1[expect_line.core].answered[i]) begin
      record = l1[expect_line.core].answered[i];
      if (record.line != line || snoop_name(record.kind) != expect_line.snoop) continue;
      same_snoop++;
      if (expect_line.during != "" &&
          !(record.own_valid && txn_name(record.own_kind) == expect_line.during)) begin
        continue;
      end
      if (expect_line.answer_given && (record.resp & ANSWER_BITS) != expect_line.answer) continue;
      matched++;
    end
    $display("case line %0d: core %0d answered %0d %s snoops of line %0d, %0d as expected",
             expect_line.number, expect_line.core, same_snoop, expect_line.snoop,
             expect_line.line, matched);
    if (matched == 0) begin
      tb_error($sformatf("case line %0d: the race did not happen, no %s snoop of line %0d to core %0d%s%s",
                         expect_line.number, expect_line.snoop, expect_line.line,
                         expect_line.core,
                         expect_line.during != "" ? {" during its ", expect_line.during} : "",
                         expect_line.answer_given ?
                             $sformatf(" answered %05b", expect_line.answer) : ""));
    end
  endfunction

  task automatic case_await(input string words[$], input int number);
    int core;
    int unsigned line;
    line_addr_t address;
    bit seen;
    core = words[1].atoi();
    line = words[3].atoi();
    if (core < 0 || core >= NUM_CORES || line > 1) begin
      tb_error($sformatf("case line %0d: no core %0d or line %0d", number, core, line));
      return;
    end
    address = addr_line(case_address(line));
    for (int i = 0; i < 2000; i++) begin
      seen = 1'b0;
      if (words[0] == "await") begin
        for (int s = l1[core].snoops_processed; s < l1[core].snoops.size(); s++) begin
          if (l1[core].snoops[s].line == address &&
              snoop_name(l1[core].snoops[s].kind) == words[2]) seen = 1'b1;
        end
      end else begin
        foreach (l1[core].answered[s]) begin
          if (l1[core].answered[s].line == address && l1[core].answered[s].cr_given &&
              snoop_name(l1[core].answered[s].kind) == words[2]) seen = 1'b1;
        end
      end
      if (seen) return;
      @(posedge clk);
    end
    tb_error($sformatf("case line %0d: no %s snoop of line %0d %s core %0d in 2000 cycles",
                       number, words[2], line, words[0] == "await" ? "reached" : "answered by",
                       core));
  endtask

  task automatic case_mask(input string who, input string value, input int number);
    way_mask_t masks[NUM_CORES];
    int core;
    logic [31:0] active;
    for (int c = 0; c < NUM_CORES; c++) begin
      reg_read(OFFSET_MASK_ACTIVE + 12'(4 * c), active);
      masks[c] = way_mask_t'(active);
    end
    core = who.atoi();
    if (who != "all" && (who != $sformatf("%0d", core) || core < 0 || core >= NUM_CORES)) begin
      tb_error($sformatf("case line %0d: no core %s", number, who));
      return;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if (who == "all" || c == core) masks[c] = way_mask_t'(value.atohex());
    end
    commit_masks(masks);
  endtask

  task automatic run_case(input string name, output bit found);
    int file;
    int number;
    string text;
    string words[$];
    int core;
    int unsigned line;
    int unsigned cycles;
    logic [7:0] value;
    addr_t addr;
    fl2_tb_req req;
    fl2_tb_req issued[$];
    case_expect_t expects[$];
    case_expect_t expect_line;

    found = 1'b0;
    file = $fopen({case_dir, "/", name, ".case"}, "r");
    if (file == 0) return;
    found = 1'b1;
    shadow.lock_enabled = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) l1[c].record_snoops = 1'b1;
    number = 0;

    while ($fgets(text, file) > 0) begin
      number++;
      split_words(text, words);
      if (words.size() == 0 || words[0].substr(0, 0) == "#") continue;
      if (words[0] == "wait" && words.size() == 2) begin
        cycles = words[1].atoi();
        wait_cycles(cycles);
      end else if (words[0] == "snoopdelay" && words.size() == 3) begin
        core = words[1].atoi();
        cycles = words[2].atoi();
        if (core < 0 || core >= NUM_CORES) begin
          tb_error($sformatf("case line %0d: no core %0d", number, core));
        end else begin
          set_snoop_delay(core, cycles, cycles);
        end
      end else if (words[0] inside {"await", "awaitcr"} && words.size() == 4) begin
        case_await(words, number);
      end else if (words[0] == "decide" && words.size() == 3) begin
        core = words[1].atoi();
        line = words[2].atoi();
        if (core < 0 || core >= NUM_CORES || line > 1) begin
          tb_error($sformatf("case line %0d not understood: %s", number, text));
        end else begin
          l1[core].decide_now(addr_line(case_address(line)), 1'b1);
        end
      end else if (words[0] inside {"snoopkeep", "snoopdata", "snoopunique", "ids"} &&
                   words.size() == 3) begin
        core = words[1].atoi();
        cycles = words[2].atoi();
        if (core < 0 || core >= NUM_CORES) begin
          tb_error($sformatf("case line %0d: no core %0d", number, core));
        end else if (words[0] == "snoopkeep") begin
          l1[core].snoop_keep_pct = cycles;
        end else if (words[0] == "snoopdata") begin
          l1[core].snoop_data_pct = cycles;
        end else if (words[0] == "snoopunique") begin
          l1[core].snoop_unique_pct = cycles;
        end else begin
          set_ids(core, cycles, cycles, cycles, cycles);
        end
      end else if (words[0] == "mask" && words.size() == 3) begin
        case_mask(words[1], words[2], number);
      end else if (words[0] == "expect" && words.size() >= 4) begin
        if (parse_expect(words, number, expect_line)) expects.push_back(expect_line);
        else tb_error($sformatf("case line %0d not understood: %s", number, text));
      end else if (words.size() == 3 || words.size() == 4) begin
        core = words[0].atoi();
        line = words[2].atoi();
        value = words.size() == 4 ? 8'(words[3].atohex()) : 8'h00;
        if (core < 0 || core >= NUM_CORES || line > 1 || words[0] != $sformatf("%0d", core)) begin
          tb_error($sformatf("case line %0d not understood: %s", number, text));
          continue;
        end
        addr = case_address(line);
        while (l1[core].reqs.exists(addr_line(addr)) && l1[core].reqs[addr_line(addr)].size() > 0)
          @(posedge clk);
        case_request(core, words[1], addr, words.size() == 4, value, req);
        if (req != null) begin
          issued.push_back(req);
          l1_wait_accepted(req);
        end
      end else begin
        tb_error($sformatf("case line %0d not understood: %s", number, text));
      end
    end
    $fclose(file);
    foreach (issued[i]) l1_wait(issued[i]);
    wait_quiet();

    if (expects.size() == 0) tb_error("case file has no expect line");
    foreach (expects[i]) check_expect(expects[i]);
  endtask
