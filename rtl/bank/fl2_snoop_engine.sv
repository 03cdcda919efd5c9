// Snoop fan-out and CR/CD collection for the MSHRs of one bank
//
// An MSHR that needs snoops gets a target mask when it is allocated. Each core has its
// own request register, fed round-robin from the MSHRs that still owe that core a snoop.
// CR responses are taken from every core in the same cycle. CD beats of a line snoop go
// to the MSHR's line buffer and those of a back-invalidation to the victim's write-back
// entry, one beat per cycle on each path. An owner that answers IsShared=1 without
// data while it has a WriteBack or WriteClean of the line pending makes the MSHR wait
// until that write has merged.
module fl2_snoop_engine
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
#(
    parameter int unsigned BANK_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input mshr_cmd_e cmd,
    input mshr_idx_t cmd_idx,
    input core_idx_t cmd_port,
    input line_addr_t alloc_line,
    input core_mask_t alloc_targets,
    input logic [3:0] alloc_kind,
    input core_mask_t alloc_owner,
    input logic alloc_victim,
    input tag_t alloc_victim_tag,
    input logic alloc_victim_wb,
    input wb_idx_t wb_free_idx,

    fl2_snp_if.bank snp,

    // Write-back entries that hold their L2 copy, and the P3 write port
    input logic [WB_ENTRIES-1:0] wb_copied,
    input logic wb_port_busy,

    output logic [NUM_MSHRS-1:0] done,
    output logic [NUM_MSHRS-1:0] cr_data,
    output snoop_result_t [NUM_MSHRS-1:0] result,
    output lb_write_t lb_write,
    output wb_beat_write_t wb_beat
);

  // Per MSHR
  line_addr_t line[NUM_MSHRS];
  logic [3:0] kind[NUM_MSHRS];
  logic to_victim[NUM_MSHRS];
  logic has_wb[NUM_MSHRS];
  wb_idx_t wb_idx[NUM_MSHRS];
  core_mask_t owner[NUM_MSHRS];
  core_mask_t to_send[NUM_MSHRS];
  core_mask_t cr_wait[NUM_MSHRS];
  core_mask_t snooped[NUM_MSHRS];
  core_mask_t kept[NUM_MSHRS];
  core_mask_t passed_dirty[NUM_MSHRS];
  core_mask_t transfer[NUM_MSHRS];
  core_mask_t cd_done[NUM_MSHRS];
  core_mask_t awaited[NUM_MSHRS];
  logic last_valid;
  mshr_idx_t last_mshr;
  core_idx_t last_port;
  logic merge_valid;
  mshr_idx_t merge_mshr;
  core_idx_t merge_port;
  logic line_data[NUM_MSHRS];

  logic ready_q;
  core_mask_t cmd_port_mask;
  logic cmd_wrote;

  assign cmd_port_mask = core_mask_t'(1) << cmd_port;
  assign cmd_wrote = cmd inside {MCMD_WROTE, MCMD_MERGE_START};

  always_comb begin
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      done[m] = to_send[m] == '0 && cr_wait[m] == '0 && (transfer[m] & ~cd_done[m]) == '0
          && awaited[m] == '0;
      result[m].snooped = snooped[m];
      result[m].kept = kept[m];
      result[m].passed_dirty = passed_dirty[m];
      result[m].line_data = line_data[m];
    end
  end

  // Snoop answers that carry data this cycle
  always_comb begin
    cr_data = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (snp.cr_valid[c] && ready_q && snp.cr[c].resp[CR_DATA_TRANSFER]) begin
        cr_data[snp.cr[c].tag] = 1'b1;
      end
    end
  end

  // Request registers, one per core
  logic [NUM_CORES-1:0] req_load;
  mshr_idx_t req_pick[NUM_CORES];
  mshr_idx_t req_pointer[NUM_CORES];

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      logic found;
      found = 1'b0;
      req_pick[c] = '0;
      for (int unsigned k = 0; k < NUM_MSHRS; k++) begin
        mshr_idx_t m;
        m = req_pointer[c] + mshr_idx_t'(k);
        if (to_send[m][c] && !found) begin
          found = 1'b1;
          req_pick[c] = m;
        end
      end
      req_load[c] = found && ready_q && (!snp.req_valid[c] || snp.req_ready[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp.req_valid <= '0;
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        req_pointer[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (req_load[c]) begin
          snp.req_valid[c] <= 1'b1;
          req_pointer[c]   <= req_pick[c] + mshr_idx_t'(1);
        end else if (snp.req_ready[c]) begin
          snp.req_valid[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (req_load[c]) begin
        snp.req[c].line  <= line[req_pick[c]];
        snp.req[c].snoop <= kind[req_pick[c]];
        snp.req[c].tag   <= req_pick[c];
      end
    end
  end

  // CR is always taken once out of reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign snp.cr_ready = {NUM_CORES{ready_q}};

  // CD routing
  logic [NUM_CORES-1:0] cd_to_line;
  logic [NUM_CORES-1:0] cd_to_wb;
  logic [NUM_CORES-1:0] cd_drop;
  logic [NUM_CORES-1:0] line_grant;
  logic [NUM_CORES-1:0] wb_grant;
  core_idx_t cd_pointer;
  beat_idx_t cd_beat[NUM_CORES];

  always_comb begin
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      mshr_idx_t m;
      m = snp.cd[c].tag;
      cd_drop[c] = snp.cd_valid[c] && ready_q
          && (kind[m] == ACSNOOP_MAKE_INVALID || (to_victim[m] && !has_wb[m]));
      cd_to_wb[c] = snp.cd_valid[c] && ready_q && !cd_drop[c] && to_victim[m]
          && wb_copied[wb_idx[m]] && !wb_port_busy;
      cd_to_line[c] = snp.cd_valid[c] && ready_q && !cd_drop[c] && !to_victim[m];
    end
  end

  always_comb begin
    line_grant = '0;
    wb_grant   = '0;
    for (int unsigned k = 0; k < NUM_CORES; k++) begin
      core_idx_t c;
      c = cd_pointer + core_idx_t'(k);
      if (cd_to_line[c] && line_grant == '0) begin
        line_grant[c] = 1'b1;
      end
      if (cd_to_wb[c] && wb_grant == '0) begin
        wb_grant[c] = 1'b1;
      end
    end
  end

  assign snp.cd_ready = cd_drop | line_grant | wb_grant;

  always_comb begin
    lb_write = '0;
    wb_beat  = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (line_grant[c]) begin
        lb_write.valid = 1'b1;
        lb_write.addr  = {snp.cd[c].tag, cd_beat[c]};
        lb_write.data  = snp.cd[c].data;
      end
      if (wb_grant[c]) begin
        wb_beat.valid = 1'b1;
        wb_beat.entry = wb_idx[snp.cd[c].tag];
        wb_beat.beat  = cd_beat[c];
        wb_beat.data  = snp.cd[c].data;
      end
    end
  end

  // The ingress drops a write from its pending list in the cycle after our RSP_DONE, so
  // write_pending in a CR of the merge cycle or the next one, or of any cycle while a
  // partial write waits for its second pass, still names the merged write and is
  // ignored. A window belongs to one MSHR and core, because the core may merge a write
  // of another line meanwhile. P2 sends one command a cycle and the staging register
  // holds one partial write, so one register of each kind is enough.

  function automatic logic recent_write(mshr_idx_t m, core_idx_t c);
    return (last_valid && last_mshr == m && last_port == c)
        || (merge_valid && merge_mshr == m && merge_port == c)
        || ((cmd_wrote || cmd == MCMD_MERGE_DONE) && cmd_idx == m && cmd_port == c);
  endfunction

  // State updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
        to_send[m] <= '0;
        cr_wait[m] <= '0;
        snooped[m] <= '0;
        kept[m] <= '0;
        passed_dirty[m] <= '0;
        transfer[m] <= '0;
        cd_done[m] <= '0;
        awaited[m] <= '0;
        line_data[m] <= 1'b0;
        to_victim[m] <= 1'b0;
        has_wb[m] <= 1'b0;
        kind[m] <= '0;
        wb_idx[m] <= '0;
        owner[m] <= '0;
      end
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        cd_beat[c] <= '0;
      end
      cd_pointer  <= '0;
      last_valid  <= 1'b0;
      last_mshr   <= '0;
      last_port   <= '0;
      merge_valid <= 1'b0;
      merge_mshr  <= '0;
      merge_port  <= '0;
    end else begin
      // A partial write is answered only after its second pass, which starts the window
      last_valid <= cmd == MCMD_WROTE || (cmd == MCMD_MERGE_DONE && merge_valid
          && merge_mshr == cmd_idx && merge_port == cmd_port);
      last_mshr <= cmd_idx;
      last_port <= cmd_port;
      if (cmd == MCMD_MERGE_START) begin
        merge_valid <= 1'b1;
        merge_mshr  <= cmd_idx;
        merge_port  <= cmd_port;
      end else if (cmd == MCMD_MERGE_DONE) begin
        merge_valid <= 1'b0;
      end
      // Issued requests
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (req_load[c]) begin
          to_send[req_pick[c]][c] <= 1'b0;
        end
      end

      // CR
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (snp.cr_valid[c] && ready_q) begin
          mshr_idx_t m;
          logic [4:0] resp;
          m = snp.cr[c].tag;
          resp = snp.cr[c].resp;
          cr_wait[m][c] <= 1'b0;
          kept[m][c] <= resp[CR_IS_SHARED];
          passed_dirty[m][c] <= resp[CR_PASS_DIRTY];
          transfer[m][c] <= resp[CR_DATA_TRANSFER];
          if (resp[CR_IS_SHARED] && !resp[CR_DATA_TRANSFER] && snp.cr[c].write_pending
              && owner[m][c] && !recent_write(
                  m, core_idx_t'(c)
              )) begin
            awaited[m][c] <= 1'b1;
          end
        end
      end

      // CD
      for (int unsigned c = 0; c < NUM_CORES; c++) begin
        if (snp.cd_valid[c] && snp.cd_ready[c]) begin
          mshr_idx_t m;
          m = snp.cd[c].tag;
          cd_beat[c] <= cd_beat[c] + 1'b1;
          if (snp.cd[c].last) begin
            cd_beat[c] <= '0;
            cd_done[m][c] <= 1'b1;
            if (line_grant[c]) begin
              line_data[m] <= 1'b1;
            end
          end
        end
      end
      if ((line_grant | wb_grant) != '0) begin
        cd_pointer <= cd_pointer + core_idx_t'(1);
      end

      // Writes that merged
      if (cmd_wrote) begin
        awaited[cmd_idx] <= awaited[cmd_idx] & ~cmd_port_mask;
      end

      // New transaction
      if (cmd == MCMD_ALLOC) begin
        to_send[cmd_idx] <= alloc_targets;
        cr_wait[cmd_idx] <= alloc_targets;
        snooped[cmd_idx] <= alloc_targets;
        kept[cmd_idx] <= '0;
        passed_dirty[cmd_idx] <= '0;
        transfer[cmd_idx] <= '0;
        cd_done[cmd_idx] <= '0;
        awaited[cmd_idx] <= '0;
        line_data[cmd_idx] <= 1'b0;
        kind[cmd_idx] <= alloc_kind;
        owner[cmd_idx] <= alloc_owner;
        to_victim[cmd_idx] <= alloc_victim;
        has_wb[cmd_idx] <= alloc_victim_wb;
        wb_idx[cmd_idx] <= wb_free_idx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd == MCMD_ALLOC) begin
      line[cmd_idx] <= alloc_victim ? make_line(alloc_victim_tag, line_set(alloc_line), BANK_ID) :
          alloc_line;
    end
  end

endmodule
