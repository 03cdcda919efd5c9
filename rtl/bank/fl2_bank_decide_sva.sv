// Assertions on the P1 decision, bound into fl2_bank_decide
module fl2_bank_decide_sva
  import fl2_bank_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  p1_valid,
    input pass_e p1_pass,
    input logic  tag_error,
    input logic  failed,
    input logic  victim_ok,
    input logic  set_any
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A request with no free allowed way waits on an MSHR of its set, so one must exist
  assert property (p1_valid && !tag_error && p1_pass == PASS_PORT && !failed && !victim_ok
                   |-> set_any)
  else $error("no allowed way in the set and no MSHR holding one");

endmodule

bind fl2_bank_decide fl2_bank_decide_sva u_bank_decide_sva (
    .clk(clk),
    .rst_n(rst_n),
    .p1_valid(p1_valid),
    .p1_pass(p1_op.pass),
    .tag_error(tag_error),
    .failed(failed),
    .victim_ok(victim_ok),
    .set_any(p1_cam.set_any)
);
