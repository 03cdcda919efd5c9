// Lost-line list of one bank
//
// A dirty line whose data could not be written to memory is recorded here, and reads of
// it are answered SLVERR until software clears the entry. An insert of a line already on
// the list changes nothing, and an insert into a full list is reported as an overflow.
module fl2_lost_list
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // New lost line
    input logic insert,
    input line_addr_t insert_line,
    output logic overflow,

    // Lookup of the line entering P1
    input line_addr_t query_line,
    output logic query_hit,

    // Register access
    input logic clear,
    input lost_idx_t clear_entry,
    input logic clear_all,
    output lost_entry_t [LOST_ENTRIES-1:0] entries
);

  // Free entry and duplicate check, where an entry cleared in this cycle counts as free
  logic [LOST_ENTRIES-1:0] kept;
  logic [LOST_ENTRIES-1:0] already_listed;
  logic any_free;
  lost_idx_t free_entry;

  always_comb begin
    any_free = 1'b0;
    free_entry = '0;
    for (int entry = LOST_ENTRIES - 1; entry >= 0; entry--) begin
      kept[entry] = entries[entry].valid && !clear_all
          && !(clear && clear_entry == lost_idx_t'(entry));
      already_listed[entry] = kept[entry] && entries[entry].line == insert_line;
      if (!kept[entry]) begin
        any_free = 1'b1;
        free_entry = lost_idx_t'(entry);
      end
    end
  end

  // Entries
  logic store;

  assign store = insert && already_listed == '0 && any_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries <= '0;
      overflow <= 1'b0;
    end else begin
      for (int unsigned entry = 0; entry < LOST_ENTRIES; entry++) begin
        if (clear_all || (clear && clear_entry == lost_idx_t'(entry))) begin
          entries[entry].valid <= 1'b0;
        end
      end
      if (store) begin
        entries[free_entry].valid <= 1'b1;
        entries[free_entry].line  <= insert_line;
      end
      overflow <= insert && already_listed == '0 && !any_free;
    end
  end

  // Lookup
  always_comb begin
    query_hit = 1'b0;
    for (int unsigned entry = 0; entry < LOST_ENTRIES; entry++) begin
      query_hit |= entries[entry].valid && entries[entry].line == query_line;
    end
  end

endmodule
