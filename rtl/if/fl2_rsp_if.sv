// Responses and wake-ups leaving one bank
//
// Responses and wake-ups carry no ready: every ingress must take them in the cycle
// they are valid. A wake-up in the same cycle as the NACK it answers counts.
interface fl2_rsp_if;
  import fl2_pkg::*;

  logic  valid;
  rsp_t  rsp;
  logic  wake_valid;
  wake_t wake;

  modport bank(output valid, output rsp, output wake_valid, output wake);
  modport xbar(input valid, input rsp, input wake_valid, input wake);
endinterface
