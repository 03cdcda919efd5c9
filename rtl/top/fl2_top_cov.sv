// Cover points on the block's own ports, bound into fl2_top
module fl2_top_cov
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_CORES-1:0] ace_arvalid,
    input logic [NUM_CORES-1:0] ace_arready,
    input logic [NUM_CORES-1:0][3:0] ace_arsnoop,
    input logic [NUM_CORES-1:0][1:0] ace_ardomain,
    input logic [NUM_CORES-1:0][1:0] ace_arbar,
    input logic [NUM_CORES-1:0] ace_rvalid,
    input logic [NUM_CORES-1:0] ace_rready,
    input logic [NUM_CORES-1:0][3:0] ace_rresp,
    input logic [NUM_CORES-1:0] ace_awvalid,
    input logic [NUM_CORES-1:0] ace_awready,
    input logic [NUM_CORES-1:0][2:0] ace_awsnoop,
    input logic [NUM_CORES-1:0][1:0] ace_awdomain,
    input logic [NUM_CORES-1:0][1:0] ace_awbar,
    input logic [NUM_CORES-1:0] ace_bvalid,
    input logic [NUM_CORES-1:0] ace_bready,
    input logic [NUM_CORES-1:0][1:0] ace_bresp,
    input logic [NUM_CORES-1:0] ace_acvalid,
    input logic [NUM_CORES-1:0] ace_acready,
    input logic [NUM_CORES-1:0][3:0] ace_acsnoop,

    input logic mem_rvalid,
    input logic mem_rready,
    input logic [1:0] mem_rresp,
    input logic mem_bvalid,
    input logic mem_bready,
    input logic [1:0] mem_bresp,

    input logic irq_corrected,
    input logic irq_uncorrectable,
    input logic irq_fatal,
    input logic irq_maint
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reset at the previous edge. The $rose covers skip the first cycle after a reset,
  // because the sample they compare with predates it.
  logic was_reset;

  always_ff @(posedge clk) was_reset <= !rst_n;

  // Decoding of the request tables, shapes left aside
  typedef enum logic [3:0] {
    KIND_NONE,
    KIND_READ_NOSNOOP,
    KIND_READ_SHARED,
    KIND_READ_UNIQUE,
    KIND_CLEAN_UNIQUE,
    KIND_MAKE_UNIQUE,
    KIND_CLEAN_SHARED,
    KIND_CLEAN_INVALID,
    KIND_MAKE_INVALID,
    KIND_WRITE_NOSNOOP,
    KIND_WRITE_CLEAN,
    KIND_WRITE_BACK,
    KIND_EVICT,
    KIND_OTHER
  } kind_e;

  function automatic kind_e read_kind(logic [1:0] bar, logic [1:0] domain, logic [3:0] snoop);
    logic system;
    logic shareable;
    system = domain inside {DOMAIN_NON_SHAREABLE, DOMAIN_SYSTEM};
    shareable = !system;
    if (bar != 2'b00) return KIND_OTHER;
    unique case (snoop)
      ARSNOOP_READ_NOSNOOP: return system ? KIND_READ_NOSNOOP : KIND_OTHER;
      ARSNOOP_READ_SHARED: return shareable ? KIND_READ_SHARED : KIND_OTHER;
      ARSNOOP_READ_UNIQUE: return shareable ? KIND_READ_UNIQUE : KIND_OTHER;
      ARSNOOP_CLEAN_UNIQUE: return shareable ? KIND_CLEAN_UNIQUE : KIND_OTHER;
      ARSNOOP_MAKE_UNIQUE: return shareable ? KIND_MAKE_UNIQUE : KIND_OTHER;
      ARSNOOP_CLEAN_SHARED: return domain != DOMAIN_SYSTEM ? KIND_CLEAN_SHARED : KIND_OTHER;
      ARSNOOP_CLEAN_INVALID: return domain != DOMAIN_SYSTEM ? KIND_CLEAN_INVALID : KIND_OTHER;
      ARSNOOP_MAKE_INVALID: return domain != DOMAIN_SYSTEM ? KIND_MAKE_INVALID : KIND_OTHER;
      default: return KIND_OTHER;
    endcase
  endfunction

  function automatic kind_e write_kind(logic [1:0] bar, logic [1:0] domain, logic [2:0] snoop);
    logic system;
    system = domain inside {DOMAIN_NON_SHAREABLE, DOMAIN_SYSTEM};
    if (bar != 2'b00) return KIND_OTHER;
    unique case (snoop)
      AWSNOOP_WRITE_NOSNOOP: return system ? KIND_WRITE_NOSNOOP : KIND_OTHER;
      AWSNOOP_WRITE_CLEAN: return domain != DOMAIN_SYSTEM ? KIND_WRITE_CLEAN : KIND_OTHER;
      AWSNOOP_WRITE_BACK: return domain != DOMAIN_SYSTEM ? KIND_WRITE_BACK : KIND_OTHER;
      AWSNOOP_EVICT: return !system ? KIND_EVICT : KIND_OTHER;
      default: return KIND_OTHER;
    endcase
  endfunction

  // Kinds seen this cycle on any port
  logic [KIND_OTHER:0] seen;
  logic [15:0] snoops;
  logic read_slverr;
  logic read_shared_resp;
  logic write_slverr;

  always_comb begin
    seen = '0;
    snoops = '0;
    read_slverr = 1'b0;
    read_shared_resp = 1'b0;
    write_slverr = 1'b0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      if (ace_arvalid[c] && ace_arready[c]) begin
        seen[read_kind(ace_arbar[c], ace_ardomain[c], ace_arsnoop[c])] = 1'b1;
      end
      if (ace_awvalid[c] && ace_awready[c]) begin
        seen[write_kind(ace_awbar[c], ace_awdomain[c], ace_awsnoop[c])] = 1'b1;
      end
      if (ace_acvalid[c] && ace_acready[c]) begin
        snoops[ace_acsnoop[c]] = 1'b1;
      end
      if (ace_rvalid[c] && ace_rready[c]) begin
        if (ace_rresp[c][1:0] == RESP_SLVERR) read_slverr = 1'b1;
        if (ace_rresp[c][3]) read_shared_resp = 1'b1;
      end
      if (ace_bvalid[c] && ace_bready[c] && ace_bresp[c] == RESP_SLVERR) write_slverr = 1'b1;
    end
  end

  // Request kinds
  cover_read_nosnoop :
  cover property (seen[KIND_READ_NOSNOOP]);
  cover_read_shared :
  cover property (seen[KIND_READ_SHARED]);
  cover_read_unique :
  cover property (seen[KIND_READ_UNIQUE]);
  cover_clean_unique :
  cover property (seen[KIND_CLEAN_UNIQUE]);
  cover_make_unique :
  cover property (seen[KIND_MAKE_UNIQUE]);
  cover_clean_shared :
  cover property (seen[KIND_CLEAN_SHARED]);
  cover_clean_invalid :
  cover property (seen[KIND_CLEAN_INVALID]);
  cover_make_invalid :
  cover property (seen[KIND_MAKE_INVALID]);
  cover_write_nosnoop :
  cover property (seen[KIND_WRITE_NOSNOOP]);
  cover_write_clean :
  cover property (seen[KIND_WRITE_CLEAN]);
  cover_write_back :
  cover property (seen[KIND_WRITE_BACK]);
  cover_evict :
  cover property (seen[KIND_EVICT]);
  cover_request_unsupported :
  cover property (seen[KIND_OTHER]);

  // Snoop kinds
  cover_snoop_read_shared :
  cover property (snoops[ACSNOOP_READ_SHARED]);
  cover_snoop_clean_shared :
  cover property (snoops[ACSNOOP_CLEAN_SHARED]);
  cover_snoop_clean_invalid :
  cover property (snoops[ACSNOOP_CLEAN_INVALID]);
  cover_snoop_make_invalid :
  cover property (snoops[ACSNOOP_MAKE_INVALID]);

  // Responses
  cover_read_is_shared :
  cover property (read_shared_resp);
  cover_read_slverr :
  cover property (read_slverr);
  cover_write_slverr :
  cover property (write_slverr);

  // Memory errors
  cover_mem_read_error :
  cover property (mem_rvalid && mem_rready && mem_rresp[1]);
  cover_mem_write_error :
  cover property (mem_bvalid && mem_bready && mem_bresp[1]);

  // Interrupt outputs
  cover_irq_corrected :
  cover property (disable iff (!rst_n || was_reset) $rose(irq_corrected));
  cover_irq_uncorrectable :
  cover property (disable iff (!rst_n || was_reset) $rose(irq_uncorrectable));
  cover_irq_fatal :
  cover property (disable iff (!rst_n || was_reset) $rose(irq_fatal));
  cover_irq_maint :
  cover property (disable iff (!rst_n || was_reset) $rose(irq_maint));

endmodule

bind fl2_top fl2_top_cov u_top_cov (
    .clk(clk),
    .rst_n(rst_n),
    .ace_arvalid(ace_arvalid),
    .ace_arready(ace_arready),
    .ace_arsnoop(ace_arsnoop),
    .ace_ardomain(ace_ardomain),
    .ace_arbar(ace_arbar),
    .ace_rvalid(ace_rvalid),
    .ace_rready(ace_rready),
    .ace_rresp(ace_rresp),
    .ace_awvalid(ace_awvalid),
    .ace_awready(ace_awready),
    .ace_awsnoop(ace_awsnoop),
    .ace_awdomain(ace_awdomain),
    .ace_awbar(ace_awbar),
    .ace_bvalid(ace_bvalid),
    .ace_bready(ace_bready),
    .ace_bresp(ace_bresp),
    .ace_acvalid(ace_acvalid),
    .ace_acready(ace_acready),
    .ace_acsnoop(ace_acsnoop),
    .mem_rvalid(mem_rvalid),
    .mem_rready(mem_rready),
    .mem_rresp(mem_rresp),
    .mem_bvalid(mem_bvalid),
    .mem_bready(mem_bready),
    .mem_bresp(mem_bresp),
    .irq_corrected(irq_corrected),
    .irq_uncorrectable(irq_uncorrectable),
    .irq_fatal(irq_fatal),
    .irq_maint(irq_maint)
);
