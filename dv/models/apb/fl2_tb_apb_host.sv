// APB4 host for the register block
module fl2_tb_apb_host
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic apb_psel,
    output logic apb_penable,
    output logic apb_pwrite,
    output logic [APB_ADDR_W-1:0] apb_paddr,
    output logic [APB_DATA_W-1:0] apb_pwdata,
    output logic [APB_DATA_W/8-1:0] apb_pstrb,
    output logic [2:0] apb_pprot,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic apb_pready,
    input logic apb_pslverr
);

  typedef logic [APB_ADDR_W-1:0] apb_addr_t;
  typedef logic [APB_DATA_W-1:0] apb_data_t;
  typedef logic [APB_DATA_W/8-1:0] apb_strb_t;

  typedef struct {
    longint unsigned ticket;
    logic write;
    apb_addr_t addr;
    apb_data_t data;
    apb_strb_t strb;
  } request_t;

  typedef enum int {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS
  } phase_e;

  // Configuration
  int unsigned idle_max = 3;
  int unsigned wait_limit = 64;

  // A write held on the bus through reset, to show that the slave takes nothing in reset
  bit reset_probe = 1'b0;
  apb_addr_t reset_probe_addr = '0;
  apb_data_t reset_probe_data = '0;
  int unsigned reset_accepts = 0;
  int unsigned reset_access_cycles = 0;
  logic reset_sampled = 1'b0;

  // Status
  int unsigned errors = 0;
  longint unsigned transfer_count = 0;
  logic last_slverr = 1'b0;

  request_t requests[$];
  request_t current;
  phase_e phase = BUS_IDLE;
  int unsigned idle_left = 0;
  int unsigned wait_cycles = 0;
  longint unsigned next_ticket = 0;
  longint unsigned done_ticket = 0;
  logic access_done = 1'b0;
  apb_data_t sampled_data;
  logic sampled_slverr;
  apb_data_t result_data[longint unsigned];
  logic result_slverr[longint unsigned];
  logic [63:0] rng_state = 64'h0BB0_5EED_0000_0001;

  initial begin
    int unsigned value;
    if ($value$plusargs("apb_seed=%d", value)) set_seed(value);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
  end

  function automatic void set_seed(int unsigned seed);
    rng_state = {32'h0BB0_5EED, seed} ^ 64'h9E37_79B9_7F4A_7C15;
  endfunction

  function automatic int unsigned random_below(int unsigned bound);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    if (bound == 0) return 0;
    return int'(rng_state % 64'(bound));
  endfunction

  function automatic int unsigned error_count();
    return errors;
  endfunction

  function automatic bit idle();
    return phase == BUS_IDLE && requests.size() == 0;
  endfunction

  // Sampling at the rising edge, where the slave sees the phases
  always @(posedge clk) begin
    // The slave is in reset from the edge after the first one that samples rst_n low
    if (!rst_n) begin
      if (reset_sampled && apb_psel && apb_penable) reset_access_cycles++;
      if (reset_sampled && apb_psel && apb_penable && apb_pready) reset_accepts++;
      reset_sampled = 1'b1;
      access_done = 1'b0;
      wait_cycles = 0;
    end else begin
      reset_sampled = 1'b0;
    end
    if (rst_n && apb_psel && apb_penable) begin
      if (apb_pready) begin
        access_done = 1'b1;
        sampled_data = apb_prdata;
        sampled_slverr = apb_pslverr;
        wait_cycles = 0;
      end else if (++wait_cycles == wait_limit) begin
        errors++;
        $display("%t fl2_tb_apb_host: ERROR no PREADY within %0d cycles at offset %03h", $time,
                 wait_limit, apb_paddr);
      end
    end
  end

  function automatic void finish_current(apb_data_t data, logic slverr);
    result_data[current.ticket] = data;
    result_slverr[current.ticket] = slverr;
    last_slverr = slverr;
    done_ticket = current.ticket + 1;
    transfer_count++;
  endfunction

  function automatic void start_setup();
    current = requests.pop_front();
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = current.write;
    apb_paddr = current.addr;
    apb_pwdata = current.write ? current.data : apb_data_t'(random_below(32'hFFFF_FFFF));
    apb_pstrb = current.write ? current.strb : '0;
    apb_pprot = '0;
    phase = BUS_SETUP;
  endfunction

  // Driving half a cycle after the edge, so the slave never races the host
  always @(negedge clk) begin
    if (!rst_n) begin
      if (phase != BUS_IDLE) finish_current('0, 1'b0);
      if (reset_probe) begin
        apb_penable = apb_psel;
        apb_psel = 1'b1;
        apb_pwrite = 1'b1;
        apb_paddr = reset_probe_addr;
        apb_pwdata = reset_probe_data;
        apb_pstrb = '1;
      end else begin
        apb_psel = 1'b0;
        apb_penable = 1'b0;
      end
      phase = BUS_IDLE;
      idle_left = 0;
    end else begin
      case (phase)
        BUS_IDLE: begin
          apb_psel = 1'b0;
          apb_penable = 1'b0;
          if (idle_left > 0) begin
            idle_left--;
          end else if (requests.size() > 0) begin
            start_setup();
          end
        end
        BUS_SETUP: begin
          apb_penable = 1'b1;
          phase = BUS_ACCESS;
        end
        BUS_ACCESS: begin
          if (access_done || wait_cycles >= wait_limit) begin
            finish_current(access_done ? sampled_data : '0, access_done ? sampled_slverr : 1'b0);
            access_done = 1'b0;
            wait_cycles = 0;
            apb_psel = 1'b0;
            apb_penable = 1'b0;
            phase = BUS_IDLE;
            idle_left = random_below(idle_max + 1);
            if (idle_left == 0 && requests.size() > 0) start_setup();
          end
        end
        default: phase = BUS_IDLE;
      endcase
    end
  end

  task automatic transfer(input logic write, input apb_addr_t addr, input apb_data_t wdata,
                          input apb_strb_t strb, output apb_data_t rdata, output logic slverr);
    request_t request;
    request.ticket = next_ticket++;
    request.write = write;
    request.addr = addr;
    request.data = wdata;
    request.strb = strb;
    requests.push_back(request);
    wait (done_ticket > request.ticket);
    rdata = result_data[request.ticket];
    slverr = result_slverr[request.ticket];
    result_data.delete(request.ticket);
    result_slverr.delete(request.ticket);
  endtask

  task automatic write(input apb_addr_t addr, input apb_data_t data, input apb_strb_t strb = '1);
    apb_data_t unused_data;
    logic slverr;
    transfer(1'b1, addr, data, strb, unused_data, slverr);
  endtask

  task automatic read(input apb_addr_t addr, output apb_data_t data, output logic slverr);
    transfer(1'b0, addr, '0, '0, data, slverr);
  endtask

endmodule
