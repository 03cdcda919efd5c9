// Ingress port to bank crossbar request
interface fl2_req_if;
  import fl2_pkg::*;

  logic valid;
  logic ready;
  req_t req;

  modport ingress(output valid, output req, input ready);
  modport xbar(input valid, input req, output ready);
endinterface
