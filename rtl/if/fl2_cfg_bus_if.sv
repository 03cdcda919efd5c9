// Register block view of every bank's configuration and status
//
// walk_start and lost_clear are per bank, so a set/way operation or a lost-line clear
// reaches only the bank it names. Everything else from the register block goes to every
// bank alike.
interface fl2_cfg_bus_if;
  import fl2_pkg::*;

  // Masks and commit
  way_mask_t [NUM_CORES-1:0] mask_next;
  logic commit;
  logic [NUM_BANKS-1:0] commit_done;
  logic [NUM_BANKS-1:0] init_done;

  // Way walker
  way_mask_t retired;
  way_mask_t retiring;
  logic [NUM_BANKS-1:0] walk_start;
  walk_cmd_t walk_cmd;
  logic [7:0] walk_rate;
  logic [NUM_BANKS-1:0] walk_busy;
  logic [NUM_BANKS-1:0] walk_lost;

  // Scrubber
  logic scrub_enable;
  logic [23:0] scrub_interval;

  // Errors
  logic [NUM_BANKS-1:0] err_valid;
  err_report_t [NUM_BANKS-1:0] err_report;
  lost_entry_t [NUM_BANKS-1:0][LOST_ENTRIES-1:0] lost;
  logic [NUM_BANKS-1:0] lost_clear;
  lost_idx_t lost_clear_entry;
  logic lost_clear_all;
  logic [NUM_BANKS-1:0] lost_overflow;

  // The two halves of the register block, so that each field has one driver
  modport reconfig(
      output mask_next,
      output commit,
      input commit_done,
      input init_done,
      output retired,
      output retiring,
      output walk_start,
      output walk_cmd,
      output walk_rate,
      input walk_busy,
      input walk_lost
  );

  modport errors(
      output scrub_enable,
      output scrub_interval,
      input err_valid,
      input err_report,
      input lost,
      output lost_clear,
      output lost_clear_entry,
      output lost_clear_all,
      input lost_overflow
  );

  modport banks(
      input mask_next,
      input commit,
      output commit_done,
      output init_done,
      input retired,
      input retiring,
      input walk_start,
      input walk_cmd,
      input walk_rate,
      output walk_busy,
      output walk_lost,
      input scrub_enable,
      input scrub_interval,
      output err_valid,
      output err_report,
      output lost,
      input lost_clear,
      input lost_clear_entry,
      input lost_clear_all,
      output lost_overflow
  );
endinterface
