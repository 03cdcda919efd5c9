// One core's ACE port as seen by the block
interface fl2_ace_if;
  import fl2_pkg::*;

  // Read address
  logic arvalid;
  logic arready;
  logic [ACE_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arsnoop;
  logic [1:0] ardomain;
  logic [1:0] arbar;

  // Read data
  logic rvalid;
  logic rready;
  logic [ACE_ID_W-1:0] rid;
  beat_data_t rdata;
  logic [3:0] rresp;
  logic rlast;
  logic rack;

  // Write address
  logic awvalid;
  logic awready;
  logic [ACE_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [2:0] awsnoop;
  logic [1:0] awdomain;
  logic [1:0] awbar;

  // Write data and response
  logic wvalid;
  logic wready;
  beat_data_t wdata;
  logic [BEAT_BYTES-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [ACE_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic wack;

  // Snoop channels
  logic acvalid;
  logic acready;
  logic [ADDR_W-1:0] acaddr;
  logic [3:0] acsnoop;
  logic [2:0] acprot;
  logic crvalid;
  logic crready;
  logic [4:0] crresp;
  logic cdvalid;
  logic cdready;
  beat_data_t cddata;
  logic cdlast;

  modport ingress(
      input arvalid,
      output arready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arlock,
      input arcache,
      input arprot,
      input arsnoop,
      input ardomain,
      input arbar,
      output rvalid,
      input rready,
      output rid,
      output rdata,
      output rresp,
      output rlast,
      input rack,
      input awvalid,
      output awready,
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awlock,
      input awcache,
      input awprot,
      input awsnoop,
      input awdomain,
      input awbar,
      input wvalid,
      output wready,
      input wdata,
      input wstrb,
      input wlast,
      output bvalid,
      input bready,
      output bid,
      output bresp,
      input wack
  );

  modport snoop(
      output acvalid,
      input acready,
      output acaddr,
      output acsnoop,
      output acprot,
      input crvalid,
      output crready,
      input crresp,
      input cdvalid,
      output cdready,
      input cddata,
      input cdlast
  );
endinterface
