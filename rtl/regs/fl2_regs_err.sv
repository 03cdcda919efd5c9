// Error, lost-line, scrubber and unsupported-request registers
//
// The parent register block owns the APB phases and hands us its decoded write, and we
// return read data for the addressed word and the interrupt causes raised this cycle.
// The error log itself sits in fl2_err_log, and the lost-line lists stay in the banks.
module fl2_regs_err
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic write,
    input logic [APB_ADDR_W-1:0] word_addr,
    input logic [APB_DATA_W-1:0] byte_mask,
    input logic [APB_DATA_W-1:0] write_bits,
    input logic [NUM_CORES-1:0] unsupported_read,
    input logic [NUM_CORES-1:0] unsupported_write,
    fl2_cfg_bus_if.errors cfg,
    output logic [APB_DATA_W-1:0] read_data,
    output logic irq_corrected_set,
    output logic irq_uncorrectable_set,
    output logic irq_fatal_set,
    output logic irq_unsupported_set
);

  typedef logic [APB_DATA_W-1:0] reg_data_t;
  typedef logic [APB_ADDR_W-1:0] reg_addr_t;

  // Register map
  localparam reg_addr_t ADDR_UNSUPPORTED = 12'h048;
  localparam reg_addr_t ADDR_SCRUB_CTRL = 12'h080;
  localparam reg_addr_t ADDR_SCRUB_INTERVAL = 12'h084;
  localparam reg_addr_t ADDR_ERR_STATUS = 12'h090;
  localparam reg_addr_t ADDR_ERR_INFO = 12'h094;
  localparam reg_addr_t ADDR_ERR_ADDR = 12'h098;
  localparam reg_addr_t ADDR_ERR_CORRECTED = 12'h09C;
  localparam reg_addr_t ADDR_ERR_UNCORRECTABLE = 12'h0A0;
  localparam reg_addr_t ADDR_LOST_SELECT = 12'h0B0;
  localparam reg_addr_t ADDR_LOST_ENTRY = 12'h0B4;
  localparam reg_addr_t ADDR_LOST_CLEAR = 12'h0B8;
  localparam reg_addr_t ADDR_LOST_STATUS = 12'h0BC;

  // Field positions
  localparam int unsigned UNSUPPORTED_WRITE_LSB = 16;
  localparam int unsigned SCRUB_ENABLE = 0;
  localparam int unsigned SCRUB_INTERVAL_W = 24;
  localparam logic [SCRUB_INTERVAL_W-1:0] SCRUB_INTERVAL_RESET = 24'h00_1000;
  localparam logic [SCRUB_INTERVAL_W-1:0] SCRUB_INTERVAL_MIN = 24'd16;
  localparam int unsigned ERR_STATUS_VALID = 0;
  localparam int unsigned ERR_STATUS_OVERFLOW = 1;
  localparam int unsigned ERR_INFO_CLASS_LSB = 0;
  localparam int unsigned ERR_INFO_ARRAY_LSB = 4;
  localparam int unsigned ERR_INFO_BANK_LSB = 8;
  localparam int unsigned ERR_INFO_WAY_LSB = 16;
  localparam int unsigned ERR_INFO_SET_LSB = 24;
  localparam int unsigned LOST_SELECT_BANK_LSB = 8;
  localparam int unsigned LOST_SELECT_BANK_W = 2;
  localparam int unsigned LOST_CLEAR_ONE = 0;
  localparam int unsigned LOST_CLEAR_ALL = 1;
  localparam int unsigned LOST_STATUS_OVERFLOW = 8;

  function automatic logic writes(reg_addr_t addr);
    return write && word_addr == addr;
  endfunction

  // New value of a read-write register, whose bytes with a low strobe are kept
  function automatic reg_data_t merged(reg_data_t current);
    return (current & ~byte_mask) | write_bits;
  endfunction

  // Unsupported requests, sticky per core and direction
  logic [NUM_CORES-1:0] unsupported_read_seen;
  logic [NUM_CORES-1:0] unsupported_write_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unsupported_read_seen <= '0;
      unsupported_write_seen <= '0;
    end else if (writes(ADDR_UNSUPPORTED)) begin
      unsupported_read_seen <= (unsupported_read_seen & ~write_bits[NUM_CORES-1:0])
          | unsupported_read;
      unsupported_write_seen <= (unsupported_write_seen
          & ~write_bits[UNSUPPORTED_WRITE_LSB+:NUM_CORES]) | unsupported_write;
    end else begin
      unsupported_read_seen <= unsupported_read_seen | unsupported_read;
      unsupported_write_seen <= unsupported_write_seen | unsupported_write;
    end
  end

  // Scrubber control
  logic scrub_enable;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval;
  logic scrub_enable_next;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_next;

  assign scrub_enable_next = 1'(merged(APB_DATA_W'(scrub_enable)) >> SCRUB_ENABLE);
  assign scrub_interval_next = SCRUB_INTERVAL_W'(merged(APB_DATA_W'(scrub_interval)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_enable <= 1'b0;
      scrub_interval <= SCRUB_INTERVAL_RESET;
    end else begin
      if (writes(ADDR_SCRUB_CTRL)) begin
        scrub_enable <= scrub_enable_next;
      end
      if (writes(ADDR_SCRUB_INTERVAL)) begin
        scrub_interval <= scrub_interval_next;
      end
    end
  end

  // An enable written before initialisation ends is held here until it does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.scrub_enable <= 1'b0;
      cfg.scrub_interval <= SCRUB_INTERVAL_RESET;
    end else begin
      cfg.scrub_enable <= scrub_enable && init_done;
      cfg.scrub_interval <= (scrub_interval < SCRUB_INTERVAL_MIN) ? SCRUB_INTERVAL_MIN
          : scrub_interval;
    end
  end

  // Error log
  logic log_valid;
  logic log_overflow;
  err_report_t log_first;
  bank_idx_t log_bank;
  logic [31:0] corrected_count;
  logic [31:0] uncorrectable_count;
  logic log_corrected;
  logic log_uncorrectable;
  logic log_fatal;

  fl2_err_log u_err_log (
      .clk(clk),
      .rst_n(rst_n),
      .report_valid(cfg.err_valid),
      .report(cfg.err_report),
      .clear_valid(writes(ADDR_ERR_STATUS) && write_bits[ERR_STATUS_VALID]),
      .clear_overflow(writes(ADDR_ERR_STATUS) && write_bits[ERR_STATUS_OVERFLOW]),
      .clear_corrected(writes(ADDR_ERR_CORRECTED)),
      .clear_uncorrectable(writes(ADDR_ERR_UNCORRECTABLE)),
      .first_valid(log_valid),
      .overflow(log_overflow),
      .first(log_first),
      .first_bank(log_bank),
      .corrected_count(corrected_count),
      .uncorrectable_count(uncorrectable_count),
      .corrected_event(log_corrected),
      .uncorrectable_event(log_uncorrectable),
      .fatal_event(log_fatal)
  );

  // Lost-line lists
  lost_idx_t lost_select_entry;
  logic [LOST_SELECT_BANK_W-1:0] lost_select_bank;
  logic lost_selected_exists;
  lost_entry_t lost_selected;
  logic lost_overflow;
  logic [NUM_BANKS-1:0] lost_nonempty;
  reg_data_t lost_select_now;
  lost_idx_t lost_select_entry_next;
  logic [LOST_SELECT_BANK_W-1:0] lost_select_bank_next;

  assign lost_select_now = APB_DATA_W'(lost_select_entry)
      | (APB_DATA_W'(lost_select_bank) << LOST_SELECT_BANK_LSB);
  assign lost_select_entry_next = LOST_IDX_W'(merged(lost_select_now));
  assign lost_select_bank_next = LOST_SELECT_BANK_W'(merged(lost_select_now)
      >> LOST_SELECT_BANK_LSB);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_select_entry <= '0;
      lost_select_bank <= '0;
    end else if (writes(ADDR_LOST_SELECT)) begin
      lost_select_entry <= lost_select_entry_next;
      lost_select_bank <= lost_select_bank_next;
    end
  end

  assign lost_selected_exists = 32'(lost_select_bank) < NUM_BANKS;

  always_comb begin
    lost_selected = '0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (32'(lost_select_bank) == bank) begin
        lost_selected = cfg.lost[bank][lost_select_entry];
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      lost_nonempty[bank] = 1'b0;
      for (int unsigned entry = 0; entry < LOST_ENTRIES; entry++) begin
        lost_nonempty[bank] |= cfg.lost[bank][entry].valid;
      end
      cfg.lost_clear[bank] = writes(ADDR_LOST_CLEAR) && write_bits[LOST_CLEAR_ONE]
          && 32'(lost_select_bank) == bank;
    end
  end

  assign cfg.lost_clear_entry = lost_select_entry;
  assign cfg.lost_clear_all = writes(ADDR_LOST_CLEAR) && write_bits[LOST_CLEAR_ALL];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_overflow <= 1'b0;
    end else if (|cfg.lost_overflow) begin
      lost_overflow <= 1'b1;
    end else if (writes(ADDR_LOST_STATUS) && write_bits[LOST_STATUS_OVERFLOW]) begin
      lost_overflow <= 1'b0;
    end
  end

  // Interrupt causes
  assign irq_corrected_set = log_corrected;
  assign irq_uncorrectable_set = log_uncorrectable;
  assign irq_fatal_set = log_fatal || |cfg.lost_overflow;
  assign irq_unsupported_set = |{unsupported_read, unsupported_write};

  // Read data
  always_comb begin
    read_data = '0;
    unique case (word_addr)
      ADDR_UNSUPPORTED: begin
        read_data[NUM_CORES-1:0] = unsupported_read_seen;
        read_data[UNSUPPORTED_WRITE_LSB+:NUM_CORES] = unsupported_write_seen;
      end
      ADDR_SCRUB_CTRL: read_data[SCRUB_ENABLE] = scrub_enable;
      ADDR_SCRUB_INTERVAL: read_data[SCRUB_INTERVAL_W-1:0] = scrub_interval;
      ADDR_ERR_STATUS: begin
        read_data[ERR_STATUS_VALID] = log_valid;
        read_data[ERR_STATUS_OVERFLOW] = log_overflow;
      end
      ADDR_ERR_INFO: begin
        read_data[ERR_INFO_CLASS_LSB+:3] = log_first.err_class;
        read_data[ERR_INFO_ARRAY_LSB+:2] = log_first.array;
        read_data[ERR_INFO_BANK_LSB+:BANK_W] = log_bank;
        read_data[ERR_INFO_WAY_LSB+:WAY_W] = log_first.way;
        read_data[ERR_INFO_SET_LSB+:SET_W] = log_first.set;
      end
      ADDR_ERR_ADDR: read_data[ADDR_W-1:OFFSET_W] = log_first.line;
      ADDR_ERR_CORRECTED: read_data = corrected_count;
      ADDR_ERR_UNCORRECTABLE: read_data = uncorrectable_count;
      ADDR_LOST_SELECT: begin
        read_data[LOST_IDX_W-1:0] = lost_select_entry;
        read_data[LOST_SELECT_BANK_LSB+:LOST_SELECT_BANK_W] = lost_select_bank;
      end
      ADDR_LOST_ENTRY: begin
        if (lost_selected_exists) begin
          read_data[0] = lost_selected.valid;
          read_data[ADDR_W-1:OFFSET_W] = lost_selected.line;
        end
      end
      ADDR_LOST_STATUS: begin
        read_data[NUM_BANKS-1:0] = lost_nonempty;
        read_data[LOST_STATUS_OVERFLOW] = lost_overflow;
      end
      default: read_data = '0;
    endcase
  end

endmodule
