// Register block view of every bank's configuration handshake
interface fl2_cfg_bus_if;
  import fl2_pkg::*;

  way_mask_t [NUM_CORES-1:0] mask_next;
  logic commit;
  logic [NUM_BANKS-1:0] commit_done;
  logic [NUM_BANKS-1:0] init_done;

  modport regs(output mask_next, output commit, input commit_done, input init_done);
  modport banks(input mask_next, input commit, output commit_done, output init_done);
endinterface
