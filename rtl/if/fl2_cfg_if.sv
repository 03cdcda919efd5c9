// Configuration from the register block to one bank
//
// commit is a one-cycle pulse. The bank loads mask_next into its own active masks at
// a cycle with no victim choice in P1 and raises commit_done once no reservation made
// under the old masks is left; commit_done stays high until the next commit.
interface fl2_cfg_if;
  import fl2_pkg::*;

  way_mask_t [NUM_CORES-1:0] mask_next;
  logic commit;
  logic commit_done;
  logic init_done;

  modport regs(output mask_next, output commit, input commit_done, input init_done);
  modport bank(input mask_next, input commit, output commit_done, output init_done);
endinterface
