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
    input logic [NUM_BANKS-1:0] init_done,
    input way_mask_t retired,
    input logic [NUM_BANKS-1:0] walk_start,
    input walk_cmd_t walk_cmd,
    input logic [NUM_BANKS-1:0] walk_busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reset at the previous edge. The $stable checks skip the first cycle after a reset,
  // because the sample they compare with predates it.
  logic was_reset;

  always_ff @(posedge clk) was_reset <= !rst_n;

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

  // A walk is outstanding from its start until every bank has dropped busy
  logic walking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking <= 1'b0;
    end else if (walk_start != '0) begin
      walking <= 1'b1;
    end else if (walk_busy == '0) begin
      walking <= 1'b0;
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

  assert property (disable iff (!rst_n || was_reset) waiting |-> $stable(mask_next))
  else $error("mask_next changed while a commit is outstanding");

  // Walk handshake
  assert property (walk_start != '0 |=> walk_start == '0)
  else $error("walk_start longer than one cycle");

  assert property (walk_start != '0 |-> &init_done)
  else $error("walk started before every bank initialised");

  assert property (walk_start != '0 |-> !walking)
  else $error("walk started while the previous one is outstanding");

  assert property (disable iff (!rst_n || was_reset) walking |-> $stable(walk_cmd))
  else $error("walk_cmd changed during a walk");

  assert property ((walk_start != '0 || walking) && walk_cmd.kind == WORK_RETIRE
                   |-> retired[walk_cmd.way])
  else $error("retiring way back in allocation during its walk");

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
    .commit(cfg_reconfig.commit),
    .mask_next(cfg_reconfig.mask_next),
    .commit_done(cfg_reconfig.commit_done),
    .init_done(cfg_reconfig.init_done),
    .retired(cfg_reconfig.retired),
    .walk_start(cfg_reconfig.walk_start),
    .walk_cmd(cfg_reconfig.walk_cmd),
    .walk_busy(cfg_reconfig.walk_busy)
);
