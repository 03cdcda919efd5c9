// Responses and wake-ups from every bank into one ingress port
interface fl2_port_rsp_if;
  import fl2_pkg::*;

  logic  [NUM_BANKS-1:0] valid;
  rsp_t  [NUM_BANKS-1:0] rsp;
  logic  [NUM_BANKS-1:0] wake_valid;
  wake_t [NUM_BANKS-1:0] wake;

  modport xbar(output valid, output rsp, output wake_valid, output wake);
  modport ingress(input valid, input rsp, input wake_valid, input wake);
endinterface
