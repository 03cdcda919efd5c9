// Assertions on the P1 decision, bound into fl2_bank_decide
module fl2_bank_decide_sva
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic p1_valid,
    input pass_e p1_pass,
    input mshr_idx_t p1_mshr,
    input logic hit,
    input logic single_error,
    input way_mask_t hit_ways,
    input logic info_miss,
    input logic info_drain,
    input way_idx_t info_way,
    input way_idx_t hit_way,
    input logic failed,
    input logic victim_ok,
    input logic set_any
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (p1_valid && !single_error |-> $onehot0(hit_ways))
  else $error("line found in two ways of one set");

  // A completion of a present line finds it where the MSHR holds it
  assert property (p1_valid && !single_error && p1_pass == PASS_COMPLETE && !info_miss && !info_drain
                   |-> hit && hit_way == info_way)
  else $error("MSHR %0d completed a line that moved", p1_mshr);

  assert property (p1_valid && !single_error && p1_pass == PASS_MERGE |-> hit)
  else $error("partial write merged into a line that is gone");

  // A request with no free allowed way waits on an MSHR of its set, so one must exist
  assert property (p1_valid && !single_error && p1_pass == PASS_PORT && !failed && !victim_ok
                   |-> set_any)
  else $error("no allowed way in the set and no MSHR holding one");

endmodule

bind fl2_bank_decide fl2_bank_decide_sva u_bank_decide_sva (
    .clk(clk),
    .rst_n(rst_n),
    .p1_valid(p1_valid),
    .p1_pass(p1_op.pass),
    .p1_mshr(p1_op.mshr),
    .hit(hit),
    .single_error(single_error),
    .hit_ways(hit_ways),
    .info_miss(p1_info.miss),
    .info_drain(p1_info.drain),
    .info_way(p1_info.way),
    .hit_way(hit_way),
    .failed(failed),
    .victim_ok(victim_ok),
    .set_any(p1_cam.set_any)
);
