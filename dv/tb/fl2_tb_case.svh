// Replay of the race cases in tests/cases
//
// A case line is "<core> <op> <line> [<value>]", "wait <cycles>" or
// "snoopdelay <core> <cycles>"; '#' starts a comment line. Lines 0 and 1 are two
// addresses in one set. A value is a hex byte written to every byte of the line. Each
// line is issued once the one before it was taken by the block (or finished inside the
// L1), and a request waits for the same core's earlier request to its line. A snoop
// delay is the time from AC to CR, and the answer is decided at the CR unless an Evict
// needs it earlier. A clean copy is dropped before ReadShared or ReadUnique is sent
// again, and an ACE operation that the L1's state still does not allow is skipped and
// noted.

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

    found = 1'b0;
    file = $fopen({case_dir, "/", name, ".case"}, "r");
    if (file == 0) return;
    found = 1'b1;
    shadow.lock_enabled = 1'b0;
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
  endtask
