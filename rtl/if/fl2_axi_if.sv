// AXI4 master towards the memory controller
interface fl2_axi_if;
  import fl2_pkg::*;

  logic arvalid;
  logic arready;
  logic [MEM_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;

  logic rvalid;
  logic rready;
  logic [MEM_ID_W-1:0] rid;
  beat_data_t rdata;
  logic [1:0] rresp;
  logic rlast;

  logic awvalid;
  logic awready;
  logic [MEM_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;

  logic wvalid;
  logic wready;
  beat_data_t wdata;
  logic [BEAT_BYTES-1:0] wstrb;
  logic wlast;

  logic bvalid;
  logic bready;
  logic [MEM_ID_W-1:0] bid;
  logic [1:0] bresp;

  modport master(
      output arvalid,
      input arready,
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      output arcache,
      output arprot,
      input rvalid,
      output rready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      output awvalid,
      input awready,
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awcache,
      output awprot,
      output wvalid,
      input wready,
      output wdata,
      output wstrb,
      output wlast,
      input bvalid,
      output bready,
      input bid,
      input bresp
  );
endinterface
