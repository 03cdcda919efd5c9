// Assertions on the way walker and the internal pool of one bank, bound into fl2_bank
module fl2_way_walker_sva
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input way_mask_t retired,
    input mshr_cmd_t mshr_cmd,
    input logic walk_valid,
    input logic walk_grant,
    input logic p2_walk,
    input logic walk_busy,
    input logic [NUM_MSHRS-1:0] work_mshrs,
    input logic [WB_ENTRIES-1:0] work_wb
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Victim choice in P1 saw the ways retired one cycle before the allocation in P2
  way_mask_t retired_p1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retired_p1 <= '0;
    end else begin
      retired_p1 <= retired;
    end
  end

  // Reset at the previous edge
  logic was_reset;

  always_ff @(posedge clk) was_reset <= !rst_n;

  // Grants of the last two cycles. We keep our own history, cleared by reset like the
  // pipeline, because $past would reach back across a short reset to a grant whose visit
  // the reset removed.
  logic [1:0] grant_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_history <= '0;
    end else begin
      grant_history <= {grant_history[0], walk_grant};
    end
  end

  // A refetch fills the way its line already holds, which may be retiring
  assert property (mshr_cmd.cmd == MCMD_ALLOC && mshr_cmd.alloc.miss && !mshr_cmd.alloc.refetch
                   |-> !retired_p1[mshr_cmd.alloc.way])
  else $error("allocation into retired way %0d", mshr_cmd.alloc.way);

  // Internal pool limits
  assert property ($countones(work_mshrs) <= INTERNAL_MSHRS)
  else $error("walker holds %0d MSHRs", $countones(work_mshrs));

  assert property ($countones(work_wb) <= WB_ENTRIES / 2)
  else $error("internal work holds %0d write-back entries", $countones(work_wb));

  // One visit at a time, and its outcome two cycles after the grant
  assert property (walk_grant |-> walk_valid)
  else $error("walker granted without a request");

  assert property (walk_grant |=> !walk_valid ##1 !walk_valid)
  else $error("walker requested again before the outcome of its visit");

  assert property (p2_walk == grant_history[1])
  else $error("walk outcome without a visit two cycles earlier");

  assert property (mshr_cmd.cmd == MCMD_ALLOC && mshr_cmd.alloc.work && !mshr_cmd.alloc.refetch
                   |-> p2_walk)
  else $error("work MSHR allocated by an operation that is not a walker visit");

  // A walk is not finished while one of its MSHRs is still working. A reset also clears
  // busy, so the cycle after one is skipped.
  assert property (disable iff (!rst_n || was_reset) $fell(walk_busy) |-> work_mshrs == '0)
  else $error("walk reported done with work MSHRs still busy");

endmodule

bind fl2_bank fl2_way_walker_sva u_way_walker_sva (
    .clk(clk),
    .rst_n(rst_n),
    .retired(retired),
    .mshr_cmd(mshr_cmd),
    .walk_valid(walk_req.valid),
    .walk_grant(walk_grant),
    .p2_walk(p2_walk),
    .walk_busy(walk_busy),
    .work_mshrs(work_mshrs),
    .work_wb(work_wb)
);
