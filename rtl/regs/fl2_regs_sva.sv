// Assertions on the register block, bound into fl2_regs
module fl2_regs_sva
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pslverr,
    input logic pready,
    input logic commit,
    input way_mask_t [NUM_CORES-1:0] mask_next,
    input logic [NUM_BANKS-1:0] commit_done,
    input logic [NUM_BANKS-1:0] init_done
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A commit is outstanding from its pulse until every bank reports done
  logic waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
    end else if (commit) begin
      waiting <= 1'b1;
    end else if (&commit_done) begin
      waiting <= 1'b0;
    end
  end

  // APB
  assert property (!pslverr)
  else $error("PSLVERR asserted");

  assert property (disable iff (1'b0) !rst_n |=> !pready)
  else $error("PREADY high in the first cycle after reset");

  // Commit handshake
  assert property (commit |=> !commit)
  else $error("commit longer than one cycle");

  assert property (commit |-> &init_done)
  else $error("commit before every bank initialised");

  assert property (commit |-> !waiting)
  else $error("commit while the previous one is outstanding");

  assert property (waiting |-> $stable(mask_next))
  else $error("mask_next changed while a commit is outstanding");

  for (genvar core = 0; core < NUM_CORES; core++) begin : gen_core
    assert property (commit |-> mask_next[core] != '0)
    else $error("commit leaves core %0d without a way", core);
  end

endmodule

bind fl2_regs fl2_regs_sva u_regs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .pslverr(apb.pslverr),
    .pready(apb.pready),
    .commit(cfg.commit),
    .mask_next(cfg.mask_next),
    .commit_done(cfg.commit_done),
    .init_done(cfg.init_done)
);
