// APB4 register block with the mask commit and the interrupt outputs
//
// Every access after the first cycle out of reset completes with no wait state, and
// read data is registered in the setup phase. A commit is checked when it is written, takes a copy
// of the shadow masks, waits for tag initialisation if it has to, and then sends one
// commit pulse to every bank. The copy becomes MASK_ACTIVE once every bank is done.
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

  typedef logic [APB_DATA_W-1:0] reg_data_t;
  typedef logic [APB_ADDR_W-1:0] reg_addr_t;

  // Register map
  localparam reg_addr_t ADDR_ID = 12'h000;
  localparam reg_addr_t ADDR_BUILD = 12'h004;
  localparam reg_addr_t ADDR_STATUS = 12'h008;
  localparam reg_addr_t ADDR_MASK_SHADOW = 12'h010;
  localparam reg_addr_t ADDR_MASK_ACTIVE = 12'h020;
  localparam reg_addr_t ADDR_COMMIT = 12'h030;
  localparam reg_addr_t ADDR_COMMIT_STATUS = 12'h034;
  localparam reg_addr_t ADDR_IRQ_STATUS = 12'h040;
  localparam reg_addr_t ADDR_IRQ_ENABLE = 12'h044;

  localparam reg_data_t ID_VALUE = 32'h464C_3201;
  localparam reg_data_t BUILD_VALUE = {
    8'(SETS_PER_BANK), 8'(NUM_MSHRS), 4'(NUM_BANKS), 4'(NUM_CORES), 8'(NUM_WAYS)
  };

  // Interrupt causes
  localparam int unsigned IRQ_W = 10;
  localparam int unsigned IRQ_CORRECTED = 0;
  localparam int unsigned IRQ_UNCORRECTABLE = 1;
  localparam int unsigned IRQ_FATAL = 2;
  localparam int unsigned IRQ_UNSUPPORTED = 3;
  localparam int unsigned IRQ_COMMIT_DONE = 4;
  localparam int unsigned IRQ_COMMIT_REJECTED = 5;
  localparam int unsigned IRQ_MAINT_LOW = 4;
  localparam int unsigned IRQ_MAINT_HIGH = 9;

  // Field positions
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_COMMIT_BUSY = 1;
  localparam int unsigned COMMIT_GO = 0;
  localparam int unsigned COMMIT_BUSY = 0;
  localparam int unsigned COMMIT_DONE = 1;
  localparam int unsigned COMMIT_REJECTED = 2;

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_WAIT_INIT,
    COMMIT_PULSE,
    COMMIT_WAIT_BANKS
  } commit_state_e;

  // APB phases, with PREADY low until the first cycle after reset has passed
  logic ready;
  logic setup;
  logic write;
  reg_addr_t word_addr;
  reg_data_t byte_mask;
  reg_data_t write_bits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= 1'b1;
    end
  end

  assign setup = apb.psel && (!apb.penable || !ready);
  assign write = apb.psel && apb.penable && apb.pwrite && ready;
  assign word_addr = {apb.paddr[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    for (int unsigned lane = 0; lane < APB_DATA_W / 8; lane++) begin
      byte_mask[lane*8+:8] = {8{apb.pstrb[lane]}};
    end
  end

  assign write_bits = apb.pwdata & byte_mask;

  function automatic logic mask_slot(reg_addr_t addr, reg_addr_t base, int unsigned core);
    return addr == base + reg_addr_t'(4 * core);
  endfunction

  // Shadow masks
  way_mask_t [NUM_CORES-1:0] mask_shadow;
  way_mask_t [NUM_CORES-1:0] mask_pending;
  way_mask_t [NUM_CORES-1:0] mask_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_shadow <= '1;
    end else if (write) begin
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        if (mask_slot(word_addr, ADDR_MASK_SHADOW, core)) begin
          mask_shadow[core] <= (mask_shadow[core] & ~byte_mask[NUM_WAYS-1:0])
              | write_bits[NUM_WAYS-1:0];
        end
      end
    end
  end

  // Commit
  commit_state_e commit_state;
  logic commit_write;
  logic masks_usable;
  logic commit_accept;
  logic commit_reject;
  logic commit_finish;
  logic commit_done;
  logic commit_rejected;
  logic init_done;

  assign init_done = &cfg.init_done;
  assign commit_write = write && word_addr == ADDR_COMMIT && write_bits[COMMIT_GO];

  always_comb begin
    masks_usable = 1'b1;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if (mask_shadow[core] == '0) masks_usable = 1'b0;
    end
  end

  assign commit_accept = commit_write && commit_state == COMMIT_IDLE && masks_usable;
  assign commit_reject = commit_write && !commit_accept;
  assign commit_finish = commit_state == COMMIT_WAIT_BANKS && &cfg.commit_done;

  // Banks clear commit_done on the pulse, so it is only looked at from the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_state <= COMMIT_IDLE;
      mask_pending <= '1;
      mask_active  <= '1;
    end else begin
      unique case (commit_state)
        COMMIT_IDLE: begin
          if (commit_accept) begin
            mask_pending <= mask_shadow;
            commit_state <= init_done ? COMMIT_PULSE : COMMIT_WAIT_INIT;
          end
        end
        COMMIT_WAIT_INIT: begin
          if (init_done) commit_state <= COMMIT_PULSE;
        end
        COMMIT_PULSE: begin
          commit_state <= COMMIT_WAIT_BANKS;
        end
        COMMIT_WAIT_BANKS: begin
          if (commit_finish) begin
            mask_active  <= mask_pending;
            commit_state <= COMMIT_IDLE;
          end
        end
        default: commit_state <= COMMIT_IDLE;
      endcase
    end
  end

  assign cfg.commit = commit_state == COMMIT_PULSE;
  assign cfg.mask_next = mask_pending;

  // Retirement, maintenance, scrubbing and the error log are not built yet
  assign cfg.retired = '0;
  assign cfg.walk_start = '0;
  assign cfg.walk_cmd = '0;
  assign cfg.walk_rate = 8'd8;
  assign cfg.scrub_enable = 1'b0;
  assign cfg.scrub_interval = 24'h00_1000;
  assign cfg.lost_clear = '0;
  assign cfg.lost_clear_entry = '0;
  assign cfg.lost_clear_all = 1'b0;

  // Commit status, cleared by software or by the next accepted commit
  logic status_write;

  assign status_write = write && word_addr == ADDR_COMMIT_STATUS;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_done <= 1'b0;
      commit_rejected <= 1'b0;
    end else begin
      if (commit_accept || (status_write && write_bits[COMMIT_DONE])) begin
        commit_done <= 1'b0;
      end else if (commit_finish) begin
        commit_done <= 1'b1;
      end
      if (commit_accept || (status_write && write_bits[COMMIT_REJECTED])) begin
        commit_rejected <= 1'b0;
      end
      if (commit_reject) begin
        commit_rejected <= 1'b1;
      end
    end
  end

  // Interrupts
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_active;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_COMMIT_DONE] = commit_finish;
    irq_set[IRQ_COMMIT_REJECTED] = commit_reject;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
    end else begin
      if (write && word_addr == ADDR_IRQ_STATUS) begin
        irq_status <= (irq_status & ~write_bits[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status <= irq_status | irq_set;
      end
      if (write && word_addr == ADDR_IRQ_ENABLE) begin
        irq_enable <= (irq_enable & ~byte_mask[IRQ_W-1:0]) | write_bits[IRQ_W-1:0];
      end
    end
  end

  assign irq_active = irq_status & irq_enable;
  assign irq_corrected = irq_active[IRQ_CORRECTED];
  assign irq_uncorrectable = irq_active[IRQ_UNCORRECTABLE] || irq_active[IRQ_UNSUPPORTED];
  assign irq_fatal = irq_active[IRQ_FATAL];
  assign irq_maint = |irq_active[IRQ_MAINT_HIGH:IRQ_MAINT_LOW];

  // Read data, registered in the setup phase and again while PREADY is low
  reg_data_t read_data;
  reg_data_t prdata;

  always_comb begin
    read_data = '0;
    unique case (word_addr)
      ADDR_ID: read_data = ID_VALUE;
      ADDR_BUILD: read_data = BUILD_VALUE;
      ADDR_STATUS: begin
        read_data[STATUS_INIT_DONE]   = init_done;
        read_data[STATUS_COMMIT_BUSY] = commit_state != COMMIT_IDLE;
      end
      ADDR_COMMIT_STATUS: begin
        read_data[COMMIT_BUSY] = commit_state != COMMIT_IDLE;
        read_data[COMMIT_DONE] = commit_done;
        read_data[COMMIT_REJECTED] = commit_rejected;
      end
      ADDR_IRQ_STATUS: read_data = APB_DATA_W'(irq_status);
      ADDR_IRQ_ENABLE: read_data = APB_DATA_W'(irq_enable);
      default: begin
        for (int unsigned core = 0; core < NUM_CORES; core++) begin
          if (mask_slot(word_addr, ADDR_MASK_SHADOW, core)) begin
            read_data = APB_DATA_W'(mask_shadow[core]);
          end
          if (mask_slot(word_addr, ADDR_MASK_ACTIVE, core)) begin
            read_data = APB_DATA_W'(mask_active[core]);
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata <= '0;
    end else if (setup) begin
      prdata <= read_data;
    end
  end

  assign apb.prdata  = prdata;
  assign apb.pready  = ready;
  assign apb.pslverr = 1'b0;

endmodule
