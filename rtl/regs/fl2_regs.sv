// APB4 register block and interrupt outputs
//
// Every access after the first cycle out of reset completes with no wait state, and
// read data is registered in the setup phase. Commits, retirements and maintenance
// commands are checked and run by fl2_reconfig, and this block only decodes them.
module fl2_regs
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    fl2_apb_if.slave apb,
    fl2_cfg_bus_if.reconfig cfg_reconfig,
    fl2_cfg_bus_if.errors cfg_errors,
    input logic [NUM_CORES-1:0] unsupported_read,
    input logic [NUM_CORES-1:0] unsupported_write,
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

  // Retirement and maintenance registers
  localparam reg_addr_t ADDR_RETIRE = 12'h050;
  localparam reg_addr_t ADDR_RECOMMISSION = 12'h054;
  localparam reg_addr_t ADDR_RETIRED = 12'h058;
  localparam reg_addr_t ADDR_RETIRE_STATUS = 12'h05C;
  localparam reg_addr_t ADDR_MAINT_CMD = 12'h060;
  localparam reg_addr_t ADDR_MAINT_SETWAY = 12'h064;
  localparam reg_addr_t ADDR_MAINT_START = 12'h068;
  localparam reg_addr_t ADDR_MAINT_END = 12'h06C;
  localparam reg_addr_t ADDR_MAINT_STATUS = 12'h070;
  localparam reg_addr_t ADDR_WALK_RATE = 12'h088;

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
  localparam int unsigned IRQ_RETIRE_DONE = 6;
  localparam int unsigned IRQ_RETIRE_REJECTED = 7;
  localparam int unsigned IRQ_MAINT_DONE = 8;
  localparam int unsigned IRQ_MAINT_REJECTED = 9;
  localparam int unsigned IRQ_MAINT_LOW = 4;
  localparam int unsigned IRQ_MAINT_HIGH = 9;

  // Field positions
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_COMMIT_BUSY = 1;
  localparam int unsigned STATUS_RETIRE_BUSY = 2;
  localparam int unsigned STATUS_MAINT_BUSY = 3;
  localparam int unsigned COMMIT_GO = 0;
  localparam int unsigned COMMAND_WAY_LSB = 0;
  localparam int unsigned MAINT_OP_LSB = 0;
  localparam int unsigned MAINT_SCOPE_RANGE = 4;
  localparam int unsigned SETWAY_WAY_LSB = 0;
  localparam int unsigned SETWAY_SET_LSB = 8;
  localparam int unsigned SETWAY_BANK_LSB = 16;
  localparam int unsigned SETWAY_ALL = 31;
  localparam int unsigned SETWAY_WAY_W = 4;
  localparam int unsigned SETWAY_SET_W = 7;
  localparam int unsigned SETWAY_BANK_W = 2;
  localparam int unsigned RETIRE_WAY_LSB = 16;
  localparam logic [7:0] WALK_RATE_RESET = 8'd8;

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

  // Retirement and maintenance settings
  logic [SETWAY_WAY_W-1:0] maint_way;
  logic [SETWAY_SET_W-1:0] maint_set;
  logic [SETWAY_BANK_W-1:0] maint_bank;
  logic maint_all;
  line_addr_t maint_first;
  line_addr_t maint_last;
  logic [7:0] walk_rate;
  logic [APB_DATA_W-1:OFFSET_W] line_bits;
  logic [APB_DATA_W-1:OFFSET_W] line_mask;

  assign line_bits = write_bits[APB_DATA_W-1:OFFSET_W];
  assign line_mask = byte_mask[APB_DATA_W-1:OFFSET_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_way   <= '0;
      maint_set   <= '0;
      maint_bank  <= '0;
      maint_all   <= 1'b0;
      maint_first <= '0;
      maint_last  <= '0;
      walk_rate   <= WALK_RATE_RESET;
    end else if (write) begin
      unique case (word_addr)
        ADDR_MAINT_SETWAY: begin
          maint_way <= (maint_way & ~byte_mask[SETWAY_WAY_LSB+:SETWAY_WAY_W])
              | write_bits[SETWAY_WAY_LSB+:SETWAY_WAY_W];
          maint_set <= (maint_set & ~byte_mask[SETWAY_SET_LSB+:SETWAY_SET_W])
              | write_bits[SETWAY_SET_LSB+:SETWAY_SET_W];
          maint_bank <= (maint_bank & ~byte_mask[SETWAY_BANK_LSB+:SETWAY_BANK_W])
              | write_bits[SETWAY_BANK_LSB+:SETWAY_BANK_W];
          if (byte_mask[SETWAY_ALL]) maint_all <= write_bits[SETWAY_ALL];
        end
        ADDR_MAINT_START: maint_first <= (maint_first & ~line_mask) | line_bits;
        ADDR_MAINT_END:   maint_last <= (maint_last & ~line_mask) | line_bits;
        ADDR_WALK_RATE:   walk_rate <= (walk_rate & ~byte_mask[7:0]) | write_bits[7:0];
        default: begin
        end
      endcase
    end
  end

  // Commands and status clears
  logic commit_write;
  logic retire_write;
  logic recommission_write;
  logic maint_write;
  logic [2:1] commit_clear;
  logic [3:1] retire_clear;
  logic [3:1] maint_clear;

  assign commit_write = write && word_addr == ADDR_COMMIT && write_bits[COMMIT_GO];
  assign retire_write = write && word_addr == ADDR_RETIRE && apb.pstrb[0];
  assign recommission_write = write && word_addr == ADDR_RECOMMISSION && apb.pstrb[0];
  assign maint_write = write && word_addr == ADDR_MAINT_CMD && apb.pstrb[0];
  assign commit_clear = (write && word_addr == ADDR_COMMIT_STATUS) ? write_bits[2:1] : '0;
  assign retire_clear = (write && word_addr == ADDR_RETIRE_STATUS) ? write_bits[3:1] : '0;
  assign maint_clear = (write && word_addr == ADDR_MAINT_STATUS) ? write_bits[3:1] : '0;

  // Reconfiguration engine
  logic init_done;
  way_mask_t [NUM_CORES-1:0] mask_active;
  way_mask_t retired_ways;
  logic [2:0] commit_status;
  logic [3:0] retire_status;
  way_idx_t retire_way;
  logic [3:0] maint_status;
  logic commit_finish;
  logic commit_reject;
  logic retire_finish;
  logic retire_reject;
  logic maint_finish;
  logic maint_reject;

  fl2_reconfig u_reconfig (
      .clk(clk),
      .rst_n(rst_n),
      .commit_write(commit_write),
      .mask_shadow(mask_shadow),
      .retire_write(retire_write),
      .recommission_write(recommission_write),
      .command_way(write_bits[COMMAND_WAY_LSB+:4]),
      .maint_write(maint_write),
      .maint_op(write_bits[MAINT_OP_LSB+:2]),
      .maint_range(write_bits[MAINT_SCOPE_RANGE]),
      .maint_all(maint_all),
      .maint_way(maint_way),
      .maint_set(maint_set),
      .maint_bank(maint_bank),
      .maint_first(maint_first),
      .maint_last(maint_last),
      .walk_rate(walk_rate),
      .commit_clear(commit_clear),
      .retire_clear(retire_clear),
      .maint_clear(maint_clear),
      .init_done(init_done),
      .mask_active(mask_active),
      .retired_ways(retired_ways),
      .commit_status(commit_status),
      .retire_status(retire_status),
      .retire_way(retire_way),
      .maint_status(maint_status),
      .commit_finish(commit_finish),
      .commit_reject(commit_reject),
      .retire_finish(retire_finish),
      .retire_reject(retire_reject),
      .maint_finish(maint_finish),
      .maint_reject(maint_reject),
      .cfg(cfg_reconfig)
  );

  // Errors, lost lines, scrubber and unsupported requests
  reg_data_t err_read_data;
  logic err_corrected;
  logic err_uncorrectable;
  logic err_fatal;
  logic err_unsupported;

  fl2_regs_err u_err (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .write(write),
      .word_addr(word_addr),
      .byte_mask(byte_mask),
      .write_bits(write_bits),
      .unsupported_read(unsupported_read),
      .unsupported_write(unsupported_write),
      .cfg(cfg_errors),
      .read_data(err_read_data),
      .irq_corrected_set(err_corrected),
      .irq_uncorrectable_set(err_uncorrectable),
      .irq_fatal_set(err_fatal),
      .irq_unsupported_set(err_unsupported)
  );

  // Interrupts
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_active;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CORRECTED] = err_corrected;
    irq_set[IRQ_UNCORRECTABLE] = err_uncorrectable;
    irq_set[IRQ_FATAL] = err_fatal;
    irq_set[IRQ_UNSUPPORTED] = err_unsupported;
    irq_set[IRQ_COMMIT_DONE] = commit_finish;
    irq_set[IRQ_COMMIT_REJECTED] = commit_reject;
    irq_set[IRQ_RETIRE_DONE] = retire_finish;
    irq_set[IRQ_RETIRE_REJECTED] = retire_reject;
    irq_set[IRQ_MAINT_DONE] = maint_finish;
    irq_set[IRQ_MAINT_REJECTED] = maint_reject;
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
        read_data[STATUS_COMMIT_BUSY] = commit_status[0];
        read_data[STATUS_RETIRE_BUSY] = retire_status[0];
        read_data[STATUS_MAINT_BUSY]  = maint_status[0];
      end
      ADDR_COMMIT_STATUS: read_data = APB_DATA_W'(commit_status);
      ADDR_IRQ_STATUS: read_data = APB_DATA_W'(irq_status);
      ADDR_IRQ_ENABLE: read_data = APB_DATA_W'(irq_enable);

      // Retirement and maintenance
      ADDR_RETIRED: read_data = APB_DATA_W'(retired_ways);
      ADDR_RETIRE_STATUS: begin
        read_data[3:0] = retire_status;
        read_data[RETIRE_WAY_LSB+:WAY_W] = retire_way;
      end
      ADDR_MAINT_SETWAY: begin
        read_data[SETWAY_WAY_LSB+:SETWAY_WAY_W] = maint_way;
        read_data[SETWAY_SET_LSB+:SETWAY_SET_W] = maint_set;
        read_data[SETWAY_BANK_LSB+:SETWAY_BANK_W] = maint_bank;
        read_data[SETWAY_ALL] = maint_all;
      end
      ADDR_MAINT_START: read_data = {maint_first, OFFSET_W'(0)};
      ADDR_MAINT_END: read_data = {maint_last, OFFSET_W'(0)};
      ADDR_MAINT_STATUS: read_data = APB_DATA_W'(maint_status);
      ADDR_WALK_RATE: read_data = APB_DATA_W'(walk_rate);
      default: begin
        read_data = err_read_data;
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
