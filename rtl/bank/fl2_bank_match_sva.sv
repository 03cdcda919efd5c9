// Assertions on the P1 tag match, bound into fl2_bank_match
module fl2_bank_match_sva
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic p1_valid,
    input pass_e p1_pass,
    input mshr_idx_t p1_mshr,
    input logic hit,
    input logic tag_error,
    input way_mask_t hit_ways,
    input logic info_miss,
    input logic info_drain,
    input way_idx_t info_way,
    input way_idx_t hit_way
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (p1_valid && !tag_error |-> $onehot0(hit_ways))
  else $error("line found in two ways of one set");

  // A completion of a present line finds it where the MSHR holds it
  assert property (p1_valid && !tag_error && p1_pass == PASS_COMPLETE && !info_miss && !info_drain
                   |-> hit && hit_way == info_way)
  else $error("MSHR %0d completed a line that moved", p1_mshr);

  assert property (p1_valid && !tag_error && p1_pass == PASS_MERGE |-> hit)
  else $error("partial write merged into a line that is gone");

endmodule

bind fl2_bank_match fl2_bank_match_sva u_bank_match_sva (
    .clk(clk),
    .rst_n(rst_n),
    .p1_valid(p1_valid),
    .p1_pass(p1_pass),
    .p1_mshr(p1_mshr),
    .hit(hit),
    .tag_error(tag_error),
    .hit_ways(hit_ways),
    .info_miss(p1_info_miss),
    .info_drain(p1_info_drain),
    .info_way(p1_info_way),
    .hit_way(hit_way)
);
