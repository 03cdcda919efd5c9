// Reconfiguration engine: mask commits, way retirement and maintenance walks
//
// We check every command when it is written and either reject it or record it, so the
// register block stays a decoder. A recorded command waits until every bank has
// initialised its tags, then sends one pulse to the banks it concerns and stays busy
// until they report done. Retirement and maintenance share the way walkers, so only one
// of them runs at a time, while a commit may run beside either.
module fl2_reconfig
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commands decoded by the register block
    input logic commit_write,
    input way_mask_t [NUM_CORES-1:0] mask_shadow,
    input logic retire_write,
    input logic recommission_write,
    input logic [3:0] command_way,
    input logic maint_write,
    input logic [1:0] maint_op,
    input logic maint_range,
    input logic maint_all,
    input logic [3:0] maint_way,
    input logic [6:0] maint_set,
    input logic [1:0] maint_bank,
    input line_addr_t maint_first,
    input line_addr_t maint_last,
    input logic [7:0] walk_rate,

    // Status bits written with 1
    input logic [2:1] commit_clear,
    input logic [3:1] retire_clear,
    input logic [3:1] maint_clear,

    // Status
    output logic init_done,
    output way_mask_t [NUM_CORES-1:0] mask_active,
    output way_mask_t retired_ways,
    output logic [2:0] commit_status,
    output logic [3:0] retire_status,
    output way_idx_t retire_way,
    output logic [3:0] maint_status,

    // Interrupt events
    output logic commit_finish,
    output logic commit_reject,
    output logic retire_finish,
    output logic retire_reject,
    output logic maint_finish,
    output logic maint_reject,

    fl2_cfg_bus_if.reconfig cfg
);

  localparam int unsigned CACHE_LINES = NUM_BANKS * SETS_PER_BANK * NUM_WAYS;

  // Status bit positions
  localparam int unsigned ST_BUSY = 0;
  localparam int unsigned ST_DONE = 1;
  localparam int unsigned ST_REJECTED = 2;
  localparam int unsigned ST_ERROR = 3;

  // Maintenance operation codes
  localparam logic [1:0] MAINT_CLEAN = 2'd1;
  localparam logic [1:0] MAINT_INVALIDATE = 2'd2;

  typedef enum logic [1:0] {
    STEP_IDLE,
    STEP_WAIT_INIT,
    STEP_PULSE,
    STEP_WAIT_BANKS
  } step_e;

  assign init_done = &cfg.init_done;

  // Allocation checks
  way_mask_t [NUM_CORES-1:0] mask_pending;
  step_e commit_step;
  step_e walk_step;
  logic walk_retire;
  way_mask_t retiring;
  way_mask_t out_of_use;
  way_mask_t command_bit;
  logic command_way_ok;
  logic shadow_usable;
  logic retire_usable;

  assign out_of_use = retired_ways | retiring;
  assign command_way_ok = 32'(command_way) < NUM_WAYS;
  assign command_bit = command_way_ok ? way_mask_t'(1) << command_way : '0;

  // During a commit some banks still run the old masks, so a retirement must leave a
  // way under both the old and the new ones
  always_comb begin
    shadow_usable = 1'b1;
    retire_usable = 1'b1;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if ((mask_shadow[core] & ~out_of_use) == '0) shadow_usable = 1'b0;
      if ((mask_active[core] & ~out_of_use & ~command_bit) == '0) retire_usable = 1'b0;
      if (commit_step != STEP_IDLE && (mask_pending[core] & ~out_of_use & ~command_bit) == '0) begin
        retire_usable = 1'b0;
      end
    end
  end

  // Commit
  logic commit_accept;

  assign commit_accept = commit_write && commit_step == STEP_IDLE && shadow_usable;
  assign commit_reject = commit_write && !commit_accept;
  assign commit_finish = commit_step == STEP_WAIT_BANKS && &cfg.commit_done;

  // Banks clear commit_done on the pulse, so it is only looked at from the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_step  <= STEP_IDLE;
      mask_pending <= '1;
      mask_active  <= '1;
    end else begin
      unique case (commit_step)
        STEP_IDLE: begin
          if (commit_accept) begin
            mask_pending <= mask_shadow;
            commit_step  <= init_done ? STEP_PULSE : STEP_WAIT_INIT;
          end
        end
        STEP_WAIT_INIT: begin
          if (init_done) commit_step <= STEP_PULSE;
        end
        STEP_PULSE: begin
          commit_step <= STEP_WAIT_BANKS;
        end
        STEP_WAIT_BANKS: begin
          if (commit_finish) begin
            mask_active <= mask_pending;
            commit_step <= STEP_IDLE;
          end
        end
        default: commit_step <= STEP_IDLE;
      endcase
    end
  end

  assign cfg.commit = commit_step == STEP_PULSE;
  assign cfg.mask_next = mask_pending;

  // Retirement and recommissioning
  logic walk_idle;
  logic retire_accept;
  logic recommission_accept;
  logic recommission_reject;

  assign walk_idle = walk_step == STEP_IDLE;
  assign retire_accept = retire_write && walk_idle && command_way_ok
      && (retired_ways & command_bit) == '0 && retire_usable;
  assign recommission_accept = recommission_write && !(!walk_idle && walk_retire)
      && (retired_ways & command_bit) != '0;
  assign recommission_reject = recommission_write && !recommission_accept;
  assign retire_reject = (retire_write && !retire_accept) || recommission_reject;

  // Maintenance
  logic maint_accept;
  logic range_ok;
  logic range_large;
  line_addr_t range_span;

  assign range_span = maint_last - maint_first;
  assign range_ok = maint_last >= maint_first;
  assign range_large = 64'(range_span) >= 64'(CACHE_LINES);
  // A single entry must exist in this build
  logic entry_ok;

  assign entry_ok = 32'(maint_way) < NUM_WAYS && 32'(maint_set) < SETS_PER_BANK
      && 32'(maint_bank) < NUM_BANKS;
  assign maint_accept = maint_write && walk_idle && maint_op != 2'd0
      && (maint_range ? range_ok : maint_all || entry_ok);
  assign maint_reject = maint_write && !maint_accept;

  // Walk command, built once when the command is accepted
  walk_cmd_t walk_cmd;
  logic [NUM_BANKS-1:0] walk_banks;
  logic walk_finish;

  assign walk_finish   = walk_step == STEP_WAIT_BANKS && cfg.walk_busy == '0;
  assign retire_finish = (walk_finish && walk_retire) || recommission_accept;
  assign maint_finish  = walk_finish && !walk_retire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_step <= STEP_IDLE;
      walk_retire <= 1'b0;
      walk_banks <= '0;
      walk_cmd <= '0;
      retiring <= '0;
      retired_ways <= '0;
      retire_way <= '0;
    end else begin
      unique case (walk_step)
        STEP_IDLE: begin
          if (retire_accept || maint_accept) begin
            walk_step <= init_done ? STEP_PULSE : STEP_WAIT_INIT;
          end
        end
        STEP_WAIT_INIT: begin
          if (init_done) walk_step <= STEP_PULSE;
        end
        STEP_PULSE: begin
          walk_step <= STEP_WAIT_BANKS;
        end
        STEP_WAIT_BANKS: begin
          if (walk_finish) begin
            walk_step <= STEP_IDLE;
            if (walk_retire) begin
              retired_ways <= retired_ways | retiring;
              retiring <= '0;
            end
          end
        end
        default: walk_step <= STEP_IDLE;
      endcase

      if (retire_accept) begin
        walk_retire <= 1'b1;
        retiring <= command_bit;
        retire_way <= way_idx_t'(command_way);
        walk_banks <= '1;
        walk_cmd <= '0;
        walk_cmd.kind <= WORK_RETIRE;
        walk_cmd.scope <= WALK_WAY;
        walk_cmd.way <= way_idx_t'(command_way);
        walk_cmd.last_line <= '1;
      end

      if (recommission_accept) begin
        retired_ways <= retired_ways & ~command_bit;
        retire_way   <= way_idx_t'(command_way);
      end

      if (maint_accept) begin
        walk_retire <= 1'b0;
        walk_banks <= '1;
        walk_cmd <= '0;
        unique case (maint_op)
          MAINT_CLEAN: walk_cmd.kind <= WORK_CLEAN;
          MAINT_INVALIDATE: walk_cmd.kind <= WORK_INVALIDATE;
          default: walk_cmd.kind <= WORK_CLEAN_INVALIDATE;
        endcase
        walk_cmd.way <= way_idx_t'(maint_way);
        walk_cmd.set <= set_idx_t'(maint_set);
        walk_cmd.last_line <= '1;
        if (maint_range) begin
          walk_cmd.scope <= range_large ? WALK_ALL : WALK_RANGE;
          walk_cmd.first_line <= maint_first;
          walk_cmd.last_line <= maint_last;
        end else if (maint_all) begin
          walk_cmd.scope <= WALK_ALL;
        end else begin
          walk_cmd.scope <= WALK_ENTRY;
          walk_banks <= NUM_BANKS'(1) << bank_idx_t'(maint_bank);
        end
      end
    end
  end

  assign cfg.walk_start = (walk_step == STEP_PULSE) ? walk_banks : '0;
  assign cfg.walk_cmd = walk_cmd;
  assign cfg.walk_rate = walk_rate;
  assign cfg.retired = out_of_use;
  assign cfg.retiring = retiring;

  // Status, cleared by software or by the next accepted command of the same kind
  logic commit_done;
  logic commit_rejected;
  logic [ST_ERROR:ST_DONE] retire_flags;
  logic [ST_ERROR:ST_DONE] maint_flags;
  logic walk_lost;

  assign walk_lost = walk_step != STEP_IDLE && cfg.walk_lost != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_done <= 1'b0;
      commit_rejected <= 1'b0;
      retire_flags <= '0;
      maint_flags <= '0;
    end else begin
      if (commit_accept || commit_clear[ST_DONE]) begin
        commit_done <= 1'b0;
      end else if (commit_finish) begin
        commit_done <= 1'b1;
      end
      if (commit_accept || commit_clear[ST_REJECTED]) begin
        commit_rejected <= 1'b0;
      end
      if (commit_reject) begin
        commit_rejected <= 1'b1;
      end

      if (retire_accept || recommission_accept) begin
        retire_flags <= '0;
      end else begin
        retire_flags <= retire_flags & ~retire_clear;
      end
      if (retire_finish) retire_flags[ST_DONE] <= 1'b1;
      if (retire_reject) retire_flags[ST_REJECTED] <= 1'b1;
      if (walk_lost && walk_retire) retire_flags[ST_ERROR] <= 1'b1;

      if (maint_accept) begin
        maint_flags <= '0;
      end else begin
        maint_flags <= maint_flags & ~maint_clear;
      end
      if (maint_finish) maint_flags[ST_DONE] <= 1'b1;
      if (maint_reject) maint_flags[ST_REJECTED] <= 1'b1;
      if (walk_lost && !walk_retire) maint_flags[ST_ERROR] <= 1'b1;
    end
  end

  always_comb begin
    commit_status = {commit_rejected, commit_done, 1'b0};
    commit_status[ST_BUSY] = commit_step != STEP_IDLE;
    retire_status = {retire_flags, 1'b0};
    retire_status[ST_BUSY] = !walk_idle && walk_retire;
    maint_status = {maint_flags, 1'b0};
    maint_status[ST_BUSY] = !walk_idle && !walk_retire;
  end

endmodule
