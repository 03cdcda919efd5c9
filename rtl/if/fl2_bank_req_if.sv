// Requests from every port into one bank
interface fl2_bank_req_if;
  import fl2_pkg::*;

  logic [NUM_CORES-1:0] valid;
  logic [NUM_CORES-1:0] ready;
  req_t [NUM_CORES-1:0] req;

  modport xbar(output valid, output req, input ready);
  modport bank(input valid, input req, output ready);
endinterface
