// APB4 register port
interface fl2_apb_if;
  import fl2_pkg::*;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  modport slave(
      input psel,
      input penable,
      input pwrite,
      input paddr,
      input pwdata,
      input pstrb,
      input pprot,
      output prdata,
      output pready,
      output pslverr
  );
endinterface
