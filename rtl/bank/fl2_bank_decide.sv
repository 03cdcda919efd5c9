// P1 of the bank pipeline: hit check, coherence decision, victim choice and data read
//
// We compare the raw tags of the set, check the tag syndromes, look the request up in
// the directory, pick a victim on a miss and start the data RAM read. Everything decided
// here is registered into P2, and fl2_bank_update applies it to the arrays and MSHRs.
// A single-bit tag error cancels the operation so that P2 can rewrite the corrected row.
module fl2_bank_decide
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // P1 operation
    input logic p1_valid,
    input pipe_op_t p1_op,
    input line_data_t p1_data,
    input line_strb_t p1_strb,
    input cam_t p1_cam,
    input mshr_info_t p1_info,
    input logic p1_lost,

    // Tag row read in P0
    input tag_row_t  tag_rd_raw,
    input tag_row_t  tag_rd_fixed,
    input way_mask_t tag_rd_single,
    input way_mask_t tag_rd_double,

    // Corrected row and failed sets kept by P2
    input logic p1_override,
    input tag_row_t override_row,
    input logic [SETS_PER_BANK-1:0] failed_sets,
    output logic override_used,

    // Allocation policy
    input way_mask_t [NUM_CORES-1:0] mask_active,
    input way_mask_t retired,
    input way_mask_t retiring,

    // Way walker
    input line_addr_t walk_first,
    input line_addr_t walk_last,
    input logic [NUM_MSHRS-1:0] work_mshrs,

    // Victim choice
    output set_idx_t  plru_set,
    output way_mask_t plru_candidates,
    input  way_idx_t  plru_victim,

    // Data RAM read and write-back entry read
    output logic data_read,
    output logic [ROW_W-1:0] data_read_row,
    output logic wb_read,
    output wb_idx_t wb_read_entry,

    // MSHR resources
    input logic [MSHR_COUNT_W-1:0] mshr_free_count,
    input mshr_idx_t mshr_busy_idx,

    // P2 registers
    output logic p2_valid,
    output logic p2_tag_we,
    output logic p2_entry_we,
    output set_idx_t p2_set,
    output tag_row_t p2_row,
    output way_idx_t p2_way,
    output tag_entry_t p2_entry,
    output logic p2_data_we,
    output logic p2_from_staging,
    output word_mask_t p2_word_mask,
    output mshr_cmd_t p2_mcmd,
    output wb_alloc_t p2_wb,
    output logic p2_touch,
    output mshr_idx_t p2_rsp_mshr,
    output logic p2_rsp_from_alloc,
    output logic p2_wb_from_alloc,
    output wb_idx_t p2_wb_entry,
    output logic p2_wb_read,
    output logic p2_fail,
    output logic p2_override,
    output line_addr_t p2_line,
    output core_idx_t p2_port,
    output slot_idx_t p2_slot,
    output op_e p2_opcode,
    output logic p2_partial,
    output logic p2_alloc_mshr,
    output logic p2_alloc_wb,

    // Handed to P3
    output logic d_rsp_valid,
    output rsp_kind_e d_rsp_kind,
    output logic d_rsp_error,
    output logic d_rsp_shared,
    output logic d_rsp_line,
    output logic d_self_wake,
    output logic d_read,
    output logic d_to_wb,
    output logic d_to_stage,
    output logic d_merge,
    output logic d_base_wb,
    output logic d_blend,
    output logic d_base_line,
    output line_data_t d_data,
    output line_strb_t d_strb,

    output logic p2_walk,
    output logic p2_walk_revisit,
    output logic p1_victim_choice,
    output logic tag_single_event,
    output logic tag_double_event
);

  // Tag row in P1
  set_idx_t set;
  tag_t tag;
  logic use_override;
  tag_row_t row_raw;
  tag_row_t row_fixed;
  way_mask_t row_single;
  way_mask_t row_double;
  way_mask_t usable;
  way_mask_t valid_ways;
  way_mask_t hit_ways;
  logic hit;
  way_idx_t hit_way;
  tag_entry_t hit_entry_raw;
  logic single_error;
  logic failed;

  assign set = line_set(p1_op.line);
  assign tag = line_tag(p1_op.line);

  // The corrected-row match is registered from P0, so the row select comes from a flop
  assign use_override = p1_override;
  assign row_raw = use_override ? override_row : tag_rd_raw;
  assign row_fixed = use_override ? override_row : tag_rd_fixed;
  // A retiring way is still looked up and checked until its walk has emptied it, and
  // only allocation leaves it out
  way_mask_t ignored;

  assign ignored = retired & ~retiring;
  assign row_single = use_override ? '0 : tag_rd_single & ~ignored;
  assign row_double = use_override ? '0 : tag_rd_double & ~ignored;
  assign usable = ~ignored & ~row_double;
  assign single_error = p1_valid && (row_single != '0);
  assign failed = failed_sets[set] || (row_double != '0);

  always_comb begin
    hit_way = '0;
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      valid_ways[w] = row_raw[w].valid && usable[w];
      hit_ways[w]   = row_raw[w].valid && row_raw[w].tag == tag && usable[w];
    end
    // A line sits in one way at most, so the hit way and entry are OR-ed together
    // rather than picked by priority, which keeps them shallow
    hit_entry_raw = '0;
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      if (hit_ways[w]) begin
        hit_way |= way_idx_t'(w);
        hit_entry_raw |= row_raw[w];
      end
    end
  end

  assign hit = hit_ways != '0;

  // Victim choice, invalid ways first
  way_mask_t candidates;
  way_mask_t invalid_candidates;
  way_idx_t victim_way;
  logic victim_ok;
  tag_entry_t victim_entry;

  assign candidates = mask_active[p1_op.port] & ~p1_cam.set_ways & usable & ~retired;
  assign invalid_candidates = candidates & ~valid_ways;
  assign victim_ok = candidates != '0;
  assign plru_set = set;
  assign plru_candidates = candidates;

  always_comb begin
    victim_way = plru_victim;
    if (invalid_candidates != '0) begin
      for (int w = int'(NUM_WAYS) - 1; w >= 0; w--) begin
        if (invalid_candidates[w]) victim_way = way_idx_t'(w);
      end
    end
  end

  assign victim_entry = row_raw[victim_way];
  assign p1_victim_choice = p1_valid && p1_op.pass == PASS_PORT;

  // Directory
  logic internal;
  way_idx_t line_way;
  tag_entry_t entry;
  core_mask_t snoop_targets;
  logic [3:0] snoop_kind;
  logic writer_is_owner;
  tag_entry_t hit_entry;
  tag_entry_t snooped_entry;
  tag_entry_t fill_entry;
  tag_entry_t write_entry;
  tag_entry_t evict_entry;
  tag_entry_t cleaned_entry;

  assign internal = p1_op.pass != PASS_PORT;

  // Walker visits. A set/way visit takes the named way from the corrected row, so a
  // stuck tag bit cannot send the line to a wrong address, and a by-address visit takes
  // the hit way.
  logic walk_op;
  logic walk_by_way;
  way_idx_t walk_way;
  tag_entry_t walk_entry;
  line_addr_t walk_line;
  logic walk_present;
  logic walk_held;
  op_e walk_opcode;
  logic work_mshr;

  assign walk_op = p1_op.pass == PASS_WORK && p1_op.work != WORK_SCRUB;
  assign walk_by_way = !p1_op.by_line;
  assign walk_way = walk_by_way ? p1_op.way : hit_way;
  assign walk_entry = walk_by_way ? row_fixed[p1_op.way] : hit_entry_raw;
  assign walk_line = walk_by_way ? make_line(walk_entry.tag, set, BANK_ID) : p1_op.line;
  assign walk_present = walk_by_way ? walk_entry.valid && !(tag_rd_double[p1_op.way]
      && !use_override) && walk_line >= walk_first && walk_line <= walk_last : hit;
  // A reserved way may still be invalid while its fill is on the way, and a line that
  // an MSHR is filling may not be in the tags yet, so both count as held
  assign walk_held = walk_by_way ? p1_cam.set_ways[p1_op.way]
      : p1_cam.line_hit || p1_cam.victim_hit || (hit && p1_cam.set_ways[hit_way]);
  assign work_mshr = p1_op.pass == PASS_COMPLETE && work_mshrs[p1_op.mshr];

  always_comb begin
    unique case (p1_op.work)
      WORK_CLEAN: walk_opcode = OP_CLEAN_SHARED;
      WORK_INVALIDATE: walk_opcode = OP_MAKE_INVALID;
      default: walk_opcode = OP_CLEAN_INVALID;
    endcase
  end

  assign line_way = (p1_op.pass inside {PASS_COMPLETE, PASS_BLEND}) ? p1_info.way
      : walk_op ? walk_way : hit_way;
  // Without a single-bit error the raw row is the corrected row, so decisions use the
  // raw bits and keep the corrector off the P1 path
  assign entry = (p1_op.pass inside {PASS_COMPLETE, PASS_BLEND}) ? row_raw[p1_info.way]
      : walk_op ? walk_entry : hit_entry_raw;

  fl2_dir u_dir (
      .op(walk_op ? walk_opcode : p1_op.op),
      .requester(p1_op.port),
      .internal(walk_op || work_mshr),
      .entry(entry),
      .fill_tag(tag),
      .snooped(p1_info.snooped),
      .kept(p1_info.kept),
      .passed_dirty(p1_info.passed_dirty),
      .snoop_targets(snoop_targets),
      .snoop_kind(snoop_kind),
      .writer_is_owner(writer_is_owner),
      .hit_entry(hit_entry),
      .snooped_entry(snooped_entry),
      .fill_entry(fill_entry),
      .write_entry(write_entry),
      .evict_entry(evict_entry),
      .cleaned_entry(cleaned_entry)
  );

  core_mask_t entry_owner;
  core_mask_t victim_owner;

  assign entry_owner  = entry.owner_valid ? core_mask_t'(1) << entry.owner : '0;
  assign victim_owner = victim_entry.owner_valid ? core_mask_t'(1) << victim_entry.owner : '0;

  // Decision
  way_idx_t n_read_way;
  logic n_tag_we;
  logic n_entry_we;
  way_idx_t n_way;
  tag_entry_t n_entry;
  logic n_read;
  logic n_data_we;
  logic n_from_staging;
  word_mask_t n_word_mask;
  mshr_cmd_t n_mcmd;
  wb_alloc_t n_wb;
  logic n_touch;
  logic n_rsp_valid;
  rsp_kind_e n_rsp_kind;
  logic n_rsp_error;
  logic n_rsp_shared;
  mshr_idx_t n_rsp_mshr;
  logic n_rsp_from_alloc;
  logic n_rsp_line;
  logic n_self_wake;
  logic n_to_wb;
  logic n_wb_from_alloc;
  wb_idx_t n_wb_entry;
  logic n_to_stage;
  logic n_merge;
  logic n_wb_read;
  logic n_base_wb;
  logic n_blend;
  logic n_base_line;
  logic n_fail;
  logic n_override;
  logic n_walk_revisit;

  logic is_read_op;
  logic lost_read;
  logic wb_family;
  logic line_busy;
  logic line_reserved;
  logic own_reservation;
  logic passes;

  assign is_read_op = p1_op.op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_READ_NOSNOOP};
  assign lost_read = p1_lost && (is_read_op || p1_op.op == OP_CLEAN_UNIQUE);
  assign wb_family  = op_is_wb_family(p1_op.op);

  // A new MSHR is left for this operation after the one P2 may take now
  logic mshr_available;

  assign mshr_available = (MSHR_COUNT_W + 1)'(mshr_free_count)
      > (MSHR_COUNT_W + 1)'(p2_alloc_mshr) + (MSHR_COUNT_W + 1)'(!wb_family);
  assign line_busy = p1_cam.line_hit && !p1_cam.line_reserved;
  assign line_reserved = p1_cam.line_hit && p1_cam.line_reserved;
  assign own_reservation = line_reserved && p1_op.replay && p1_cam.reserved_ports[p1_op.port];
  assign passes = own_reservation || (line_reserved && wb_family);

  always_comb begin
    n_tag_we = 1'b0;
    n_entry_we = 1'b0;
    n_way = line_way;
    n_entry = entry;
    n_read = 1'b0;
    n_data_we = 1'b0;
    n_from_staging = 1'b0;
    n_word_mask = '1;
    n_mcmd = '0;
    n_mcmd.cmd = MCMD_NONE;
    n_mcmd.port = p1_op.port;
    n_mcmd.alloc.op = p1_op.op;
    n_mcmd.alloc.port = p1_op.port;
    n_mcmd.alloc.slot = p1_op.slot;
    n_mcmd.alloc.line = p1_op.line;
    n_mcmd.alloc.way = hit_way;
    n_mcmd.alloc.snoop_kind = snoop_kind;
    n_wb = '0;
    n_touch = 1'b0;
    n_rsp_valid = 1'b0;
    n_rsp_kind = is_read_op ? RSP_DATA : RSP_DONE;
    n_rsp_error = 1'b0;
    n_rsp_shared = p1_op.op == OP_READ_SHARED;
    n_rsp_mshr = '0;
    n_rsp_from_alloc = 1'b0;
    n_rsp_line = 1'b0;
    n_self_wake = 1'b0;
    n_to_wb = 1'b0;
    n_wb_from_alloc = 1'b0;
    n_wb_entry = '0;
    n_to_stage = 1'b0;
    n_merge = 1'b0;
    n_wb_read = 1'b0;
    n_base_wb = 1'b0;
    n_blend = 1'b0;
    n_base_line = 1'b0;
    n_fail = 1'b0;
    n_override = 1'b0;
    n_walk_revisit = 1'b0;

    if (!p1_valid) begin
      n_tag_we = 1'b0;
    end else if (single_error) begin
      // Rewrite the corrected row and repeat the operation
      n_tag_we   = 1'b1;
      n_override = 1'b1;
      if (p1_op.pass == PASS_WORK) begin
        n_walk_revisit = walk_op;
      end else if (internal) begin
        n_mcmd.cmd = MCMD_CANCEL;
        n_mcmd.idx = p1_op.mshr;
        n_mcmd.merge_pass = p1_op.pass == PASS_MERGE;
      end else begin
        n_rsp_valid = 1'b1;
        n_rsp_kind  = RSP_NACK;
        n_self_wake = 1'b1;
        n_mcmd.cmd  = MCMD_REPEAT;
        n_mcmd.idx  = '0;
      end
    end else begin
      n_fail   = row_double != '0;
      n_tag_we = row_double != '0;

      unique case (p1_op.pass)
        PASS_PORT: begin
          if (p1_cam.victim_hit) begin
            // Line on its way out
            if (p1_op.op inside {OP_WRITE_BACK, OP_WRITE_CLEAN}) begin
              n_rsp_valid = 1'b1;
              if (hit && writer_is_owner) begin
                // Merge over the write-back entry, which may already hold earlier writes
                n_wb_read = 1'b1;
                n_to_wb = 1'b1;
                n_wb_entry = p1_cam.victim_wb;
                n_merge = 1'b1;
                n_base_wb = 1'b1;
                n_tag_we = 1'b1;
                n_entry_we = 1'b1;
                n_entry = write_entry;
                n_mcmd.cmd = MCMD_WROTE;
                n_mcmd.idx = p1_cam.victim_idx;
                n_mcmd.victim_write = 1'b1;
              end
            end else if (p1_op.op == OP_EVICT) begin
              n_rsp_valid = 1'b1;
              if (hit) begin
                n_tag_we = 1'b1;
                n_entry_we = 1'b1;
                n_entry = evict_entry;
              end
            end else begin
              n_rsp_valid = 1'b1;
              n_rsp_kind  = RSP_NACK;
              // The eviction reserves nothing for its waiters, which miss and refetch
              n_rsp_mshr  = p1_cam.victim_idx;
              n_mcmd.cmd  = MCMD_WAIT_WAY;
              n_mcmd.idx  = p1_cam.victim_idx;
            end
          end else if (line_busy) begin
            // Line held by a transaction
            if (p1_op.op inside {OP_WRITE_BACK, OP_WRITE_CLEAN}) begin
              if (hit && writer_is_owner && !p1_op.partial) begin
                n_rsp_valid = 1'b1;
                n_data_we = 1'b1;
                n_word_mask = strb_words(p1_strb);
                n_tag_we = 1'b1;
                n_entry_we = 1'b1;
                n_entry = write_entry;
                n_mcmd.cmd = MCMD_WROTE;
                n_mcmd.idx = p1_cam.line_idx;
              end else if (hit && writer_is_owner) begin
                n_read = 1'b1;
                n_to_stage = 1'b1;
                n_merge = 1'b1;
                n_mcmd.cmd = MCMD_MERGE_START;
                n_mcmd.idx = p1_cam.line_idx;
              end else begin
                n_rsp_valid = 1'b1;
              end
            end else if (p1_op.op == OP_EVICT) begin
              n_rsp_valid = 1'b1;
              if (hit) begin
                n_tag_we = 1'b1;
                n_entry_we = 1'b1;
                n_entry = evict_entry;
              end
            end else begin
              n_rsp_valid = 1'b1;
              n_rsp_kind = RSP_NACK;
              n_rsp_mshr = p1_cam.line_idx;
              n_mcmd.idx = p1_cam.line_idx;
              n_mcmd.cmd = (p1_op.op inside {OP_READ_SHARED, OP_READ_NOSNOOP})
                  && p1_cam.line_mergeable ? MCMD_WAIT_MERGED : MCMD_WAIT_LINE;
            end
          end else if (line_reserved && !passes) begin
            n_rsp_valid = 1'b1;
            n_rsp_kind  = RSP_NACK;
            n_rsp_mshr  = p1_cam.line_idx;
            n_mcmd.cmd  = MCMD_WAIT_LINE;
            n_mcmd.idx  = p1_cam.line_idx;
          end else if (own_reservation && p1_cam.error_ports[p1_op.port]) begin
            // The fill this request waited on failed
            n_rsp_valid = 1'b1;
            n_rsp_error = 1'b1;
            n_mcmd.cmd  = MCMD_RELEASE;
            n_mcmd.idx  = p1_cam.line_idx;
          end else if (lost_read) begin
            // The line's last copy was lost, so memory would return stale data
            n_rsp_valid = 1'b1;
            n_rsp_error = 1'b1;
            if (own_reservation) begin
              n_mcmd.cmd = MCMD_RELEASE;
              n_mcmd.idx = p1_cam.line_idx;
            end
          end else begin
            // Line free, or its reservation passed
            if (own_reservation) begin
              n_mcmd.cmd = MCMD_RELEASE;
              n_mcmd.idx = p1_cam.line_idx;
            end
            n_mcmd.alloc.takeover = line_reserved;
            n_mcmd.idx = p1_cam.line_idx;

            if (hit) begin
              n_touch = 1'b1;
              unique case (p1_op.op)
                OP_WRITE_BACK, OP_WRITE_CLEAN, OP_WRITE_NOSNOOP: begin
                  if (p1_op.op == OP_WRITE_NOSNOOP && snoop_targets != '0) begin
                    // Invalidate the holders first and have the write come back
                    n_mcmd.cmd = MCMD_ALLOC;
                    n_mcmd.alloc.snoop_targets = snoop_targets;
                    n_mcmd.alloc.snoop_owner = entry_owner;
                    n_mcmd.alloc.prep = 1'b1;
                    n_rsp_valid = 1'b1;
                    n_rsp_kind = RSP_NACK;
                    n_rsp_from_alloc = 1'b1;
                  end else if (p1_op.op != OP_WRITE_NOSNOOP && !writer_is_owner) begin
                    n_rsp_valid = 1'b1;
                  end else if (p1_op.partial) begin
                    n_mcmd.cmd = MCMD_ALLOC;
                    n_mcmd.alloc.merge = 1'b1;
                    n_read = 1'b1;
                    n_to_stage = 1'b1;
                    n_merge = 1'b1;
                  end else begin
                    n_rsp_valid = 1'b1;
                    n_data_we = 1'b1;
                    n_word_mask = strb_words(p1_strb);
                    n_tag_we = 1'b1;
                    n_entry_we = 1'b1;
                    n_entry = write_entry;
                  end
                end
                OP_EVICT: begin
                  n_rsp_valid = 1'b1;
                  n_tag_we = 1'b1;
                  n_entry_we = 1'b1;
                  n_entry = evict_entry;
                end
                default: begin
                  if (snoop_targets != '0) begin
                    n_mcmd.cmd = MCMD_ALLOC;
                    n_mcmd.alloc.snoop_targets = snoop_targets;
                    n_mcmd.alloc.snoop_owner = entry_owner;
                  end else if (op_is_clean(p1_op.op) && entry.dirty) begin
                    // Write the line to memory and answer after the B
                    n_mcmd.cmd = MCMD_ALLOC;
                    n_mcmd.alloc.clean_wb = 1'b1;
                    n_read = 1'b1;
                    n_wb.valid = 1'b1;
                    n_wb.line = p1_op.line;
                    n_wb.dirty = 1'b1;
                    n_wb.sealed = 1'b1;
                    n_wb.notify = 1'b1;
                    n_to_wb = 1'b1;
                    n_wb_from_alloc = 1'b1;
                  end else begin
                    n_rsp_valid = 1'b1;
                    n_read = is_read_op;
                    n_tag_we = 1'b1;
                    n_entry_we = 1'b1;
                    n_entry = hit_entry;
                  end
                end
              endcase
            end else if (failed) begin
              n_rsp_valid = 1'b1;
              n_rsp_error = 1'b1;
            end else if (op_is_clean(p1_op.op)) begin
              // Answer once any write-back of the line still on its way to memory is done
              n_mcmd.cmd = MCMD_ALLOC;
              n_mcmd.alloc.drain = 1'b1;
            end else if (wb_family || p1_op.op == OP_MAKE_INVALID) begin
              n_rsp_valid = 1'b1;
            end else if (!victim_ok) begin
              // Every allowed way is held or reserved. A commit never leaves a core
              // without a way, so some MSHR of the set holds one and will wake us.
              n_rsp_valid = 1'b1;
              n_rsp_kind  = RSP_NACK;
              n_rsp_mshr  = p1_cam.set_idx;
              n_mcmd.cmd  = MCMD_WAIT_WAY;
              n_mcmd.idx  = p1_cam.set_idx;
            end else begin
              // Miss: reserve the victim way and start the eviction and the fill
              n_mcmd.cmd = MCMD_ALLOC;
              n_mcmd.alloc.way = victim_way;
              n_mcmd.alloc.miss = 1'b1;
              n_mcmd.alloc.prep = p1_op.op == OP_WRITE_NOSNOOP;
              n_rsp_valid = p1_op.op == OP_WRITE_NOSNOOP;
              n_rsp_kind = RSP_NACK;
              n_rsp_from_alloc = 1'b1;
              if (victim_entry.valid) begin
                n_mcmd.alloc.victim = 1'b1;
                n_mcmd.alloc.victim_tag = victim_entry.tag;
                n_mcmd.alloc.victim_dirty = victim_entry.dirty;
                n_mcmd.alloc.snoop_targets = victim_entry.holders;
                n_mcmd.alloc.snoop_kind = ACSNOOP_CLEAN_INVALID;
                n_mcmd.alloc.snoop_owner = victim_owner;
                if (victim_entry.dirty || victim_entry.owner_valid) begin
                  n_mcmd.alloc.victim_wb = 1'b1;
                  n_read = 1'b1;
                  n_wb.valid = 1'b1;
                  n_wb.line = make_line(victim_entry.tag, set, BANK_ID);
                  n_wb.dirty = victim_entry.dirty;
                  n_to_wb = 1'b1;
                  n_wb_from_alloc = 1'b1;
                end
              end
            end
          end
        end

        PASS_COMPLETE: begin
          n_mcmd.idx = p1_op.mshr;
          n_mcmd.cmd = MCMD_RETIRE;
          n_tag_we = 1'b1;
          n_entry_we = 1'b1;
          n_rsp_valid = !p1_info.prep && !work_mshr;
          if (p1_info.drain) begin
            n_tag_we   = row_double != '0;
            n_entry_we = 1'b0;
          end else if (p1_info.miss && (p1_info.fill_error || lost_read)) begin
            // Failed fill, or one that read memory after a write of the line failed:
            // drop the reservation, the victim is already gone
            n_entry = '0;
            n_rsp_error = 1'b1;
            n_mcmd.error = 1'b1;
          end else if (p1_info.miss) begin
            n_entry = fill_entry;
            n_data_we = 1'b1;
            n_from_staging = 1'b1;
            n_rsp_line = 1'b1;
            n_touch = 1'b1;
          end else if (op_is_clean(
                  p1_op.op
              ) && !p1_info.clean_written && (entry.dirty || p1_info.passed_dirty != '0)) begin
            // Clean step: copy the newest data to a write-back entry
            n_entry = snooped_entry;
            n_rsp_valid = 1'b0;
            n_mcmd.cmd = MCMD_CLEAN_WB;
            n_data_we = p1_info.buffered && p1_op.op == OP_CLEAN_SHARED;
            n_from_staging = 1'b1;
            n_read = !p1_info.buffered;
            n_base_line = p1_info.buffered;
            n_wb.valid = 1'b1;
            n_wb.line = p1_op.line;
            n_wb.dirty = 1'b1;
            n_wb.sealed = 1'b1;
            n_wb.notify = 1'b1;
            n_to_wb = 1'b1;
            n_wb_from_alloc = 1'b1;
          end else if (op_is_clean(p1_op.op)) begin
            // A write that merged after the copy for memory was taken keeps the line dirty
            n_entry = cleaned_entry;
            n_entry.dirty = cleaned_entry.valid && p1_info.rewritten;
          end else begin
            n_entry = snooped_entry;
            n_touch = p1_op.op != OP_MAKE_INVALID;
            n_data_we = p1_info.buffered && p1_op.op != OP_MAKE_INVALID;
            n_from_staging = 1'b1;
            n_rsp_line = p1_info.buffered;
            n_read = is_read_op && !p1_info.buffered;
          end
        end

        PASS_BLEND: begin
          // Written bytes from the array over the staged snoop data
          n_read = 1'b1;
          n_to_stage = 1'b1;
          n_blend = 1'b1;
          n_base_line = 1'b1;
        end

        PASS_MERGE: begin
          n_mcmd.idx  = p1_op.mshr;
          n_mcmd.cmd  = MCMD_MERGE_DONE;
          n_rsp_valid = 1'b1;
          if (p1_info.merge_error || !hit) begin
            n_rsp_error = 1'b1;
          end else begin
            n_data_we = 1'b1;
            n_from_staging = 1'b1;
            n_tag_we = 1'b1;
            n_entry_we = 1'b1;
            n_entry = write_entry;
          end
        end

        PASS_WORK: begin
          // A line held or reserved by a transaction is visited again later. Otherwise the
          // line is handled like a clean or invalidate hit that has no requester.
          n_mcmd.alloc.op   = walk_opcode;
          n_mcmd.alloc.line = walk_line;
          n_mcmd.alloc.way  = walk_way;
          n_mcmd.alloc.work = 1'b1;
          if (walk_op && walk_held) begin
            n_walk_revisit = 1'b1;
          end else if (walk_op && walk_present && snoop_targets != '0) begin
            n_mcmd.cmd = MCMD_ALLOC;
            n_mcmd.alloc.snoop_targets = snoop_targets;
            n_mcmd.alloc.snoop_owner = entry_owner;
          end else if (walk_op && walk_present && walk_opcode != OP_MAKE_INVALID && entry.dirty)
              begin
            n_mcmd.cmd = MCMD_ALLOC;
            n_mcmd.alloc.clean_wb = 1'b1;
            n_read = 1'b1;
            n_wb.valid = 1'b1;
            n_wb.line = walk_line;
            n_wb.dirty = 1'b1;
            n_wb.sealed = 1'b1;
            n_wb.notify = 1'b1;
            n_to_wb = 1'b1;
            n_wb_from_alloc = 1'b1;
          end else if (walk_op && walk_present) begin
            n_tag_we = 1'b1;
            n_entry_we = 1'b1;
            n_entry = hit_entry;
          end else if (p1_op.work == WORK_SCRUB && !p1_op.by_line) begin
            // A scrub read only reads its way, and the bank makes any correction write
            n_read = 1'b1;
          end
        end

        default: begin
        end

      endcase

      // A request that needs a new MSHR while none is left, besides the one kept for
      // write-backs, waits for any MSHR to be released
      if (n_mcmd.cmd == MCMD_ALLOC && !n_mcmd.alloc.takeover && !mshr_available && !wb_family
          && p1_op.pass == PASS_WORK) begin
        n_tag_we = row_double != '0;
        n_read = 1'b0;
        n_wb = '0;
        n_to_wb = 1'b0;
        n_wb_from_alloc = 1'b0;
        n_mcmd.cmd = MCMD_NONE;
        n_walk_revisit = 1'b1;
      end else if (n_mcmd.cmd == MCMD_ALLOC && !n_mcmd.alloc.takeover && !mshr_available
          && !wb_family) begin
        n_tag_we = row_double != '0;
        n_entry_we = 1'b0;
        n_read = 1'b0;
        n_data_we = 1'b0;
        n_wb = '0;
        n_touch = 1'b0;
        n_to_wb = 1'b0;
        n_wb_from_alloc = 1'b0;
        n_to_stage = 1'b0;
        n_merge = 1'b0;
        n_wb_read = 1'b0;
        n_base_wb = 1'b0;
        n_rsp_valid = 1'b1;
        n_rsp_kind = RSP_NACK;
        n_rsp_error = 1'b0;
        n_rsp_from_alloc = 1'b0;
        n_rsp_mshr = mshr_busy_idx;
        n_mcmd.cmd = MCMD_WAIT_WAY;
        n_mcmd.idx = mshr_busy_idx;
      end
    end
  end

  // P2 registers
  logic p2_op_partial;
  line_data_t p2_data;
  line_strb_t p2_strb;
  logic p2_rsp_valid;
  rsp_kind_e p2_rsp_kind;
  logic p2_rsp_error;
  logic p2_rsp_shared;
  logic p2_rsp_line;
  logic p2_self_wake;
  logic p2_read;
  logic p2_to_wb;
  logic p2_to_stage;
  logic p2_merge;
  logic p2_base_wb;
  logic p2_blend;
  logic p2_base_line;
  logic p2_single;
  logic p2_double;
  tag_row_t cleaned_row;

  // Entries with a double-bit error are written back as invalid
  always_comb begin
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      cleaned_row[w] = row_double[w] ? '0 : row_fixed[w];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
      p2_tag_we <= 1'b0;
      p2_data_we <= 1'b0;
      p2_mcmd <= '0;
      p2_wb <= '0;
      p2_touch <= 1'b0;
      p2_rsp_valid <= 1'b0;
      p2_self_wake <= 1'b0;
      p2_read <= 1'b0;
      p2_to_wb <= 1'b0;
      p2_to_stage <= 1'b0;
      p2_wb_read <= 1'b0;
      p2_fail <= 1'b0;
      p2_override <= 1'b0;
      p2_single <= 1'b0;
      p2_double <= 1'b0;
      p2_alloc_wb <= 1'b0;
      p2_walk <= 1'b0;
      p2_walk_revisit <= 1'b0;
    end else begin
      p2_valid <= p1_valid;
      p2_tag_we <= n_tag_we;
      p2_data_we <= n_data_we;
      p2_mcmd <= n_mcmd;
      p2_wb <= n_wb;
      p2_touch <= n_touch;
      p2_rsp_valid <= n_rsp_valid;
      p2_self_wake <= n_self_wake;
      p2_read <= n_read;
      p2_to_wb <= n_to_wb;
      p2_to_stage <= n_to_stage;
      p2_wb_read <= n_wb_read;
      p2_fail <= n_fail;
      p2_override <= n_override;
      p2_single <= single_error;
      p2_double <= p1_valid && row_double != '0;
      p2_alloc_wb <= n_wb.valid;
      p2_walk <= p1_valid && walk_op;
      p2_walk_revisit <= n_walk_revisit;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_valid) begin
      p2_op_partial <= p1_op.partial;
      p2_line <= p1_op.line;
      p2_port <= p1_op.port;
      p2_slot <= p1_op.slot;
      p2_opcode <= p1_op.op;
      p2_entry_we <= n_entry_we;
      p2_set <= set;
      p2_row <= cleaned_row;
      p2_way <= n_way;
      p2_entry <= n_entry;
      p2_from_staging <= n_from_staging;
      p2_word_mask <= n_word_mask;
      p2_rsp_kind <= n_rsp_kind;
      p2_rsp_error <= n_rsp_error;
      p2_rsp_shared <= n_rsp_shared;
      p2_rsp_mshr <= n_rsp_mshr;
      p2_rsp_from_alloc <= n_rsp_from_alloc;
      p2_rsp_line <= n_rsp_line;
      p2_wb_from_alloc <= n_wb_from_alloc;
      p2_wb_entry <= n_wb_entry;
      p2_merge <= n_merge;
      p2_base_wb <= n_base_wb;
      p2_blend <= n_blend;
      p2_base_line <= n_base_line;
      p2_data <= p1_data;
      p2_strb <= p1_strb;
    end
  end

  assign p2_partial = p2_valid && p2_op_partial;
  assign p2_alloc_mshr = p2_mcmd.cmd == MCMD_ALLOC && !p2_mcmd.alloc.takeover;

  // Data RAM read of the hit or victim way, and the write-back entry read for a merge
  // into an eviction
  assign n_read_way = (p1_op.pass == PASS_WORK && !walk_op) ? p1_op.way
      : (p1_op.pass == PASS_PORT && !hit) ? victim_way : line_way;
  assign data_read = n_read;
  assign data_read_row = {set, n_read_way};
  assign wb_read = n_wb_read;
  assign wb_read_entry = p1_cam.victim_wb;

  assign override_used = p1_valid && use_override && !single_error;

  // Handed to P3
  assign d_rsp_valid = p2_rsp_valid;
  assign d_rsp_kind = p2_rsp_kind;
  assign d_rsp_error = p2_rsp_error;
  assign d_rsp_shared = p2_rsp_shared;
  assign d_rsp_line = p2_rsp_line;
  assign d_self_wake = p2_self_wake;
  assign d_read = p2_read;
  assign d_to_wb = p2_to_wb;
  assign d_to_stage = p2_to_stage;
  assign d_merge = p2_merge;
  assign d_base_wb = p2_base_wb;
  assign d_blend = p2_blend;
  assign d_base_line = p2_base_line;
  assign d_data = p2_data;
  assign d_strb = p2_strb;

  assign tag_single_event = p2_single;
  assign tag_double_event = p2_double;

endmodule
