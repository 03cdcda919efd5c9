// Assertions on the bank arbiter, bound into fl2_bank_arb
module fl2_bank_arb_sva
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_CORES-1:0] grant_port,
    input logic grant_pass,
    input logic pass_valid,
    input req_t [NUM_CORES-1:0] port_req,
    input set_idx_t pass_set,
    input logic p1_valid,
    input set_idx_t p1_set,
    input logic p1_writes_data,
    input logic p2_valid,
    input set_idx_t p2_set
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (!(grant_pass && grant_port != '0))
  else $error("internal pass and port granted together");

  // Same-set hazard: nothing enters P0 while an older operation on its set is in P1 or P2.
  // The arbiter relies on the MSHRs for passes and offers none on such a set.
  assert property (pass_valid |-> !(p1_valid && p1_set == pass_set)
                   && !(p2_valid && p2_set == pass_set))
  else $error("internal pass offered behind an operation on set %0d", pass_set);

  for (genvar p = 0; p < NUM_CORES; p++) begin : gen_port
    assert property (grant_port[p] |-> !(p1_valid && p1_set == addr_set(
        port_req[p].addr
    )) && !(p2_valid && p2_set == addr_set(
        port_req[p].addr
    )))
    else $error("port %0d entered behind an operation on its set", p);
  end

  // A data RAM write in P2 never meets a P1 read
  assert property ((grant_pass || grant_port != '0) |-> !(p1_valid && p1_writes_data))
  else $error("operation granted right behind a data writer");

endmodule

bind fl2_bank_arb fl2_bank_arb_sva u_bank_arb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .grant_port(grant_port),
    .grant_pass(grant_pass),
    .pass_valid(pass_valid),
    .port_req(port_req),
    .pass_set(pass_set),
    .p1_valid(p1_valid),
    .p1_set(p1_set),
    .p1_writes_data(p1_writes_data),
    .p2_valid(p2_valid),
    .p2_set(p2_set)
);
