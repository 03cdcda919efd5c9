// Assertions on the lost-line list, bound into fl2_lost_list
module fl2_lost_list_sva
  import fl2_pkg::*;
#(
    parameter int unsigned INSERTS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [INSERTS-1:0] insert,
    input line_addr_t [INSERTS-1:0] insert_line,
    input logic overflow,
    input lost_entry_t [LOST_ENTRIES-1:0] entries
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reset at the previous edge. The overflow check reads the previous cycle, whose sample
  // predates a reset, so it skips the first cycle after one.
  logic was_reset;

  always_ff @(posedge clk) was_reset <= !rst_n;

  localparam int unsigned COUNT_W = $clog2(LOST_ENTRIES + INSERTS + 1);

  logic [COUNT_W-1:0] demand;

  always_comb begin
    demand = '0;
    for (int unsigned entry = 0; entry < LOST_ENTRIES; entry++) begin
      demand += COUNT_W'(entries[entry].valid);
    end
    for (int unsigned index = 0; index < INSERTS; index++) begin
      demand += COUNT_W'(insert[index]);
    end
  end

  function automatic logic listed(lost_entry_t [LOST_ENTRIES-1:0] list, line_addr_t line);
    for (int unsigned entry = 0; entry < LOST_ENTRIES; entry++) begin
      if (list[entry].valid && list[entry].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  for (genvar first = 0; first < LOST_ENTRIES; first++) begin : gen_first
    for (genvar second = first + 1; second < LOST_ENTRIES; second++) begin : gen_second
      assert property (!(entries[first].valid && entries[second].valid
                         && entries[first].line == entries[second].line))
      else $error("line %h listed twice", entries[first].line);
    end
  end

  assert property (disable iff (!rst_n || was_reset)
      overflow |-> $past(insert != '0) && $past(demand) > COUNT_W'(LOST_ENTRIES))
  else $error("overflow without more inserts than free entries");

  // An insert is on the list in the next cycle unless the list had no room for it
  for (genvar index = 0; index < INSERTS; index++) begin : gen_insert
    assert property (insert[index] |=> listed(entries, $past(insert_line[index])) || overflow)
    else $error("lost line %h not listed", $past(insert_line[index]));
  end

endmodule

bind fl2_lost_list fl2_lost_list_sva #(
    .INSERTS(INSERTS)
) u_lost_list_sva (
    .clk(clk),
    .rst_n(rst_n),
    .insert(insert),
    .insert_line(insert_line),
    .overflow(overflow),
    .entries(entries)
);
