// Snoop requests, CR and CD between banks and snoop ports
//
// A bank instance has one element per core and a snoop port instance one element per
// bank. CR and CD are tagged with the MSHR that sent the snoop.
interface fl2_snp_if #(
    parameter int unsigned PEERS = 1
);
  import fl2_pkg::*;

  logic [PEERS-1:0] req_valid;
  logic [PEERS-1:0] req_ready;
  snp_req_t [PEERS-1:0] req;

  logic [PEERS-1:0] cr_valid;
  logic [PEERS-1:0] cr_ready;
  snp_cr_t [PEERS-1:0] cr;

  logic [PEERS-1:0] cd_valid;
  logic [PEERS-1:0] cd_ready;
  snp_cd_t [PEERS-1:0] cd;

  modport bank(
      output req_valid,
      output req,
      input req_ready,
      input cr_valid,
      input cr,
      output cr_ready,
      input cd_valid,
      input cd,
      output cd_ready
  );

  modport port(
      input req_valid,
      input req,
      output req_ready,
      output cr_valid,
      output cr,
      input cr_ready,
      output cd_valid,
      output cd,
      input cd_ready
  );
endinterface
