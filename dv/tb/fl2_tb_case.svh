// Replay of the race cases in tests/cases
//
// A case line is "<core> <op> <line> [<value>]", "wait <cycles>" or
// "snoopdelay <core> <cycles>"; '#' starts a comment line. Lines 0 and 1 are two
// addresses in one set. A value is a hex byte written to every byte of the line. Each
// line is issued once the one before it was taken by the block (or finished inside the
// L1), and a request waits for the same core's earlier request to its line. An ACE
// operation that the L1's state does not allow at that point is skipped and noted.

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
      "ReadShared": if (current == L1_I) req = l1_request(core, REQ_LOAD, addr);
      "ReadUnique": if (current == L1_I) req = l1_request(core, REQ_UPGRADE, addr);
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
      "Evict": if (current inside {L1_UC, L1_SC}) req = l1_request(core, REQ_EVICT, addr);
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
    int count;
    int number;
    string text;
    string first;
    string second;
    string third;
    string fourth;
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
      first = "";
      second = "";
      third = "";
      fourth = "";
      count = $sscanf(text, "%s %s %s %s", first, second, third, fourth);
      if (count <= 0 || first.len() == 0 || first.substr(0, 0) == "#") continue;
      if (first == "wait") begin
        cycles = second.atoi();
        wait_cycles(cycles);
      end else if (first == "snoopdelay") begin
        core = second.atoi();
        cycles = third.atoi();
        if (core < 0 || core >= NUM_CORES) tb_error($sformatf("case line %0d: no core %0d", number, core));
        else set_snoop_delay(core, cycles, cycles);
      end else begin
        core = first.atoi();
        line = third.atoi();
        value = 8'(fourth.atohex());
        if (count < 3 || core < 0 || core >= NUM_CORES || line > 1) begin
          tb_error($sformatf("case line %0d not understood: %s", number, text));
          continue;
        end
        addr = case_address(line);
        while (l1[core].reqs.exists(addr_line(addr)) && l1[core].reqs[addr_line(addr)].size() > 0)
          @(posedge clk);
        case_request(core, second, addr, count >= 4, value, req);
        if (req != null) begin
          issued.push_back(req);
          l1_wait_accepted(req);
        end
      end
    end
    $fclose(file);
    foreach (issued[i]) l1_wait(issued[i]);
    wait_quiet();
  endtask
