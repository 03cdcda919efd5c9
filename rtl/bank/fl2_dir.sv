// Directory next state for one line
//
// Given a request from core `requester` and the line's current entry, this works out
// which cores to snoop and the entry the line ends with in each way the request can end:
// a hit with no snoop, the end of a snooping transaction, a fill, a write of the owner's
// data, an Evict and the end of a clean. Snoops only ever go to cores other than the
// requester. The bank picks the output that fits the pass.
module fl2_dir
  import fl2_pkg::*;
(
    input op_e op,
    input core_idx_t requester,
    input logic internal,
    input tag_entry_t entry,
    input tag_t fill_tag,

    // Snoop outcome of the transaction
    input core_mask_t snooped,
    input core_mask_t kept,
    input core_mask_t passed_dirty,

    output core_mask_t snoop_targets,
    output logic [3:0] snoop_kind,
    output logic writer_is_owner,
    output tag_entry_t hit_entry,
    output tag_entry_t snooped_entry,
    output tag_entry_t fill_entry,
    output tag_entry_t write_entry,
    output tag_entry_t evict_entry,
    output tag_entry_t cleaned_entry
);

  core_mask_t self;
  core_mask_t others;
  core_mask_t owner_mask;
  core_mask_t dropped;
  core_mask_t owner_lost;
  logic owner_other;

  // Internal work has no requester of its own, so every holder is snooped
  assign self = internal ? '0 : core_mask_t'(1) << requester;
  assign others = entry.holders & ~self;
  assign owner_mask = entry.owner_valid ? core_mask_t'(1) << entry.owner : '0;
  assign owner_other = entry.owner_valid && (entry.owner != requester);
  assign writer_is_owner = entry.valid && entry.owner_valid && (entry.owner == requester)
      && !internal;

  // Snoops for a hit
  always_comb begin
    snoop_targets = '0;
    snoop_kind = ACSNOOP_CLEAN_INVALID;
    unique case (op)
      OP_READ_SHARED, OP_READ_NOSNOOP: begin
        snoop_targets = owner_other ? owner_mask : '0;
        snoop_kind = ACSNOOP_READ_SHARED;
      end
      OP_READ_UNIQUE, OP_CLEAN_UNIQUE, OP_MAKE_UNIQUE, OP_CLEAN_INVALID, OP_WRITE_NOSNOOP: begin
        snoop_targets = others;
      end
      OP_CLEAN_SHARED: begin
        snoop_targets = others;
        snoop_kind = ACSNOOP_CLEAN_SHARED;
      end
      OP_MAKE_INVALID: begin
        snoop_targets = others;
        snoop_kind = ACSNOOP_MAKE_INVALID;
      end
      default: begin
        snoop_targets = '0;
      end
    endcase
  end

  // Hit with no snoop
  always_comb begin
    hit_entry = entry;
    unique case (op)
      OP_READ_SHARED: begin
        hit_entry.holders = entry.holders | self;
        if (entry.owner_valid && entry.owner == requester) begin
          hit_entry.owner_valid = 1'b0;
        end
      end
      OP_READ_UNIQUE, OP_CLEAN_UNIQUE, OP_MAKE_UNIQUE: begin
        hit_entry.holders = self;
        hit_entry.owner_valid = 1'b1;
        hit_entry.owner = requester;
      end
      OP_WRITE_NOSNOOP: begin
        hit_entry.holders = '0;
        hit_entry.owner_valid = 1'b0;
      end
      OP_CLEAN_INVALID, OP_MAKE_INVALID: begin
        hit_entry = '0;
      end
      default: begin
        hit_entry = entry;
      end
    endcase
  end

  // End of a snooping transaction. Cores that answered IsShared=0 are gone, and an owner
  // that passed dirty data stops being owner. A CleanShared snoop is the exception,
  // because ACE lets the owner keep the line UniqueClean after passing its dirty data.
  assign dropped = snooped & ~kept;
  assign owner_lost = (op == OP_CLEAN_SHARED) ? dropped : (dropped | passed_dirty);

  always_comb begin
    snooped_entry = entry;
    snooped_entry.dirty = entry.dirty || (|passed_dirty);
    snooped_entry.holders = entry.holders & ~dropped;
    if (entry.owner_valid && (owner_mask & owner_lost) != '0) begin
      snooped_entry.owner_valid = 1'b0;
    end
    unique case (op)
      OP_READ_SHARED: begin
        snooped_entry.holders = (entry.holders & ~dropped) | self;
      end
      OP_READ_UNIQUE, OP_CLEAN_UNIQUE, OP_MAKE_UNIQUE: begin
        snooped_entry.holders = self;
        snooped_entry.owner_valid = 1'b1;
        snooped_entry.owner = requester;
      end
      OP_WRITE_NOSNOOP: begin
        snooped_entry.holders = '0;
        snooped_entry.owner_valid = 1'b0;
      end
      OP_MAKE_INVALID: begin
        snooped_entry = '0;
      end
      default: begin
      end
    endcase
  end

  // Fresh line after a fill
  always_comb begin
    fill_entry = '0;
    fill_entry.tag = fill_tag;
    fill_entry.valid = 1'b1;
    unique case (op)
      OP_READ_SHARED: begin
        fill_entry.holders = self;
      end
      OP_READ_UNIQUE, OP_CLEAN_UNIQUE, OP_MAKE_UNIQUE: begin
        fill_entry.holders = self;
        fill_entry.owner_valid = 1'b1;
        fill_entry.owner = requester;
      end
      default: begin
      end
    endcase
  end

  // Owner data written
  always_comb begin
    write_entry = entry;
    write_entry.dirty = 1'b1;
    if (op == OP_WRITE_BACK) begin
      write_entry.holders = entry.holders & ~self;
      if (entry.owner_valid && entry.owner == requester) begin
        write_entry.owner_valid = 1'b0;
      end
    end
  end

  // Evict
  always_comb begin
    evict_entry = entry;
    evict_entry.holders = entry.holders & ~self;
    if (entry.owner_valid && entry.owner == requester) begin
      evict_entry.owner_valid = 1'b0;
    end
  end

  // End of a clean, once memory is up to date
  always_comb begin
    cleaned_entry = snooped_entry;
    cleaned_entry.dirty = 1'b0;
    if (op != OP_CLEAN_SHARED) begin
      cleaned_entry = '0;
    end
  end

endmodule
