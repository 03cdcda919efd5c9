// Assertions on the lost-line list, bound into fl2_lost_list
module fl2_lost_list_sva
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic insert,
    input line_addr_t insert_line,
    input logic overflow,
    input lost_entry_t [LOST_ENTRIES-1:0] entries
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic full;

  always_comb begin
    full = 1'b1;
    for (int unsigned entry = 0; entry < LOST_ENTRIES; entry++) begin
      full &= entries[entry].valid;
    end
  end

  for (genvar first = 0; first < LOST_ENTRIES; first++) begin : gen_first
    for (genvar second = first + 1; second < LOST_ENTRIES; second++) begin : gen_second
      assert property (!(entries[first].valid && entries[second].valid
                         && entries[first].line == entries[second].line))
      else $error("line %h listed twice", entries[first].line);
    end
  end

  assert property (overflow |-> $past(insert) && $past(full))
  else $error("overflow without an insert into a full list");

  // An insert is on the list in the next cycle unless the list was full
  assert property (insert && !full |=> entries[0].valid && entries[0].line == $past(insert_line)
                   || entries[1].valid && entries[1].line == $past(insert_line)
                   || entries[2].valid && entries[2].line == $past(insert_line)
                   || entries[3].valid && entries[3].line == $past(insert_line))
  else $error("lost line %h not listed", $past(insert_line));

endmodule

bind fl2_lost_list fl2_lost_list_sva u_lost_list_sva (
    .clk(clk),
    .rst_n(rst_n),
    .insert(insert),
    .insert_line(insert_line),
    .overflow(overflow),
    .entries(entries)
);
