// APB4 register block
//
// A zero-wait-state APB4 slave holding the identification, status, allocation mask and
// interrupt registers. A commit is validated when it is written, waits for every bank
// to finish initialising, and is then broadcast as one pulse; it completes when every
// bank reports that no reservation made under the old masks is left.
module fl2_regs
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    fl2_apb_if.slave apb,
    fl2_cfg_bus_if.regs cfg,
    output logic irq_corrected,
    output logic irq_uncorrectable,
    output logic irq_fatal,
    output logic irq_maint
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_MASK_SHADOW = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_MASK_ACTIVE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT_STATUS = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h044;
  localparam int unsigned MAX_CORES = 4;
  localparam int unsigned IRQ_W = 10;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h464C_3201;
  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = {
    8'(SETS_PER_BANK), 8'(NUM_MSHRS), 4'(NUM_BANKS), 4'(NUM_CORES), 8'(NUM_WAYS)
  };

  // Interrupt causes
  localparam int unsigned IRQ_CORRECTED = 0;
  localparam int unsigned IRQ_UNCORRECTABLE = 1;
  localparam int unsigned IRQ_FATAL = 2;
  localparam int unsigned IRQ_UNSUPPORTED = 3;
  localparam int unsigned IRQ_COMMIT_DONE = 4;
  localparam int unsigned IRQ_COMMIT_REJECTED = 5;

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_WAIT_INIT,
    COMMIT_ISSUE,
    COMMIT_WAIT_BANKS
  } commit_state_e;

  way_mask_t [NUM_CORES-1:0] mask_shadow;
  way_mask_t [NUM_CORES-1:0] mask_active;
  way_mask_t [NUM_CORES-1:0] mask_pending;
  commit_state_e commit_state;
  logic commit_done_flag;
  logic commit_rejected_flag;
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic all_init_done;
  logic all_commit_done;

  logic apb_write;
  logic apb_read;
  logic [APB_ADDR_W-1:0] offset;
  // Only the low half of a write reaches a register in this build
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] write_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] read_data;
  logic commit_write;
  logic commit_valid;
  logic commit_finish;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  assign all_init_done = &cfg.init_done;
  assign all_commit_done = &cfg.commit_done;

  // APB access, no wait states
  assign apb_write = apb.psel && apb.penable && apb.pwrite;
  assign apb_read = apb.psel && !apb.pwrite;
  assign offset = {apb.paddr[APB_ADDR_W-1:2], 2'b00};
  assign apb.pready = 1'b1;
  assign apb.pslverr = 1'b0;

  always_comb begin
    for (int unsigned lane = 0; lane < APB_DATA_W / 8; lane++) begin
      write_data[lane*8+:8] = apb.pstrb[lane] ? apb.pwdata[lane*8+:8] : 8'h00;
    end
  end

  // Commit validation
  always_comb begin
    commit_valid = 1'b1;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if (mask_shadow[core] == '0) commit_valid = 1'b0;
    end
  end

  assign commit_write  = apb_write && (offset == ADDR_COMMIT) && write_data[0];
  assign commit_finish = (commit_state == COMMIT_WAIT_BANKS) && all_commit_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_state <= COMMIT_IDLE;
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        mask_pending[core] <= '1;
      end
    end else begin
      unique case (commit_state)
        COMMIT_IDLE: begin
          if (commit_write && commit_valid) begin
            mask_pending <= mask_shadow;
            commit_state <= all_init_done ? COMMIT_ISSUE : COMMIT_WAIT_INIT;
          end
        end
        COMMIT_WAIT_INIT: begin
          if (all_init_done) commit_state <= COMMIT_ISSUE;
        end
        COMMIT_ISSUE: begin
          commit_state <= COMMIT_WAIT_BANKS;
        end
        COMMIT_WAIT_BANKS: begin
          if (all_commit_done) commit_state <= COMMIT_IDLE;
        end
        default: commit_state <= COMMIT_IDLE;
      endcase
    end
  end

  assign cfg.commit = commit_state == COMMIT_ISSUE;
  assign cfg.mask_next = mask_pending;

  // Registers
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_COMMIT_DONE] = commit_finish;
    irq_set[IRQ_COMMIT_REJECTED] = commit_write && (!commit_valid || commit_state != COMMIT_IDLE);
  end

  assign irq_clear = (apb_write && offset == ADDR_IRQ_STATUS) ? write_data[IRQ_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        mask_shadow[core] <= '1;
        mask_active[core] <= '1;
      end
      commit_done_flag <= 1'b0;
      commit_rejected_flag <= 1'b0;
      irq_status <= '0;
      irq_enable <= '0;
    end else begin
      if (apb_write) begin
        for (int unsigned core = 0; core < NUM_CORES; core++) begin
          if (offset == ADDR_MASK_SHADOW + APB_ADDR_W'(4 * core)) begin
            mask_shadow[core] <= write_data[NUM_WAYS-1:0];
          end
        end
        if (offset == ADDR_IRQ_ENABLE) irq_enable <= write_data[IRQ_W-1:0];
      end

      if (commit_finish) begin
        mask_active <= mask_pending;
      end

      if (commit_finish) begin
        commit_done_flag <= 1'b1;
      end else if (apb_write && offset == ADDR_COMMIT_STATUS && write_data[1]) begin
        commit_done_flag <= 1'b0;
      end

      if (irq_set[IRQ_COMMIT_REJECTED]) begin
        commit_rejected_flag <= 1'b1;
      end else if (apb_write && offset == ADDR_COMMIT_STATUS && write_data[2]) begin
        commit_rejected_flag <= 1'b0;
      end

      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  // Read mux
  always_comb begin
    read_data = '0;
    unique case (offset)
      ADDR_ID: read_data = ID_VALUE;
      ADDR_BUILD: read_data = BUILD_VALUE;
      ADDR_STATUS: read_data = APB_DATA_W'({commit_state != COMMIT_IDLE, all_init_done});
      ADDR_COMMIT_STATUS: begin
        read_data = APB_DATA_W'({
          commit_rejected_flag, commit_done_flag, commit_state != COMMIT_IDLE
        });
      end
      ADDR_IRQ_STATUS: read_data = APB_DATA_W'(irq_status);
      ADDR_IRQ_ENABLE: read_data = APB_DATA_W'(irq_enable);
      default: begin
        for (int unsigned core = 0; core < MAX_CORES; core++) begin
          if (core < NUM_CORES && offset == ADDR_MASK_SHADOW + APB_ADDR_W'(4 * core)) begin
            read_data = APB_DATA_W'(mask_shadow[core]);
          end
          if (core < NUM_CORES && offset == ADDR_MASK_ACTIVE + APB_ADDR_W'(4 * core)) begin
            read_data = APB_DATA_W'(mask_active[core]);
          end
        end
      end
    endcase
  end

  assign apb.prdata = apb_read ? read_data : '0;

  // Interrupt outputs
  assign irq_corrected = irq_status[IRQ_CORRECTED] && irq_enable[IRQ_CORRECTED];
  assign irq_uncorrectable = |(irq_status & irq_enable & ((IRQ_W'(1) << IRQ_UNCORRECTABLE)
      | (IRQ_W'(1) << IRQ_UNSUPPORTED)));
  assign irq_fatal = irq_status[IRQ_FATAL] && irq_enable[IRQ_FATAL];
  assign irq_maint = |(irq_status[IRQ_W-1:IRQ_COMMIT_DONE] & irq_enable[IRQ_W-1:IRQ_COMMIT_DONE]);

endmodule
