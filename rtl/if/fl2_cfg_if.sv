// Configuration and status between the register block and one bank
//
// commit and walk_start are one-cycle pulses. The bank loads mask_next into its own
// active masks at a cycle with no victim choice in P1 and raises commit_done once no
// reservation made under the old masks is left; commit_done stays high until the next
// commit. retired holds the ways that no core may allocate into, retiring ways included,
// and retiring the one still being walked, whose lines lookups must keep finding.
// walk_busy is high from the cycle after walk_start until the bank has finished the walk.
interface fl2_cfg_if;
  import fl2_pkg::*;

  // Masks and commit
  way_mask_t [NUM_CORES-1:0] mask_next;
  logic commit;
  logic commit_done;
  logic init_done;

  // Way walker
  way_mask_t retired;
  way_mask_t retiring;
  logic walk_start;
  walk_cmd_t walk_cmd;
  logic [7:0] walk_rate;
  logic walk_busy;
  logic walk_lost;

  // Scrubber
  logic scrub_enable;
  logic [23:0] scrub_interval;

  // Errors
  logic err_valid;
  err_report_t err_report;
  lost_entry_t [LOST_ENTRIES-1:0] lost;
  logic lost_clear;
  lost_idx_t lost_clear_entry;
  logic lost_clear_all;
  logic lost_overflow;

  modport regs(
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
      input walk_lost,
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

  modport bank(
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
