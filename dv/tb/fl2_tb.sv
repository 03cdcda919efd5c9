// Top-level testbench of the Faridabad-L2 block
module fl2_tb;
  import fl2_pkg::*;
  import fl2_tb_pkg::*;

`ifdef FL2_CFG_SMALL
  localparam string BUILD_NAME = "small";
`elsif FL2_SRAM_BACKDOOR
  localparam string BUILD_NAME = "large";
`else
  localparam string BUILD_NAME = "large_nobackdoor";
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // ACE ports
  logic [NUM_CORES-1:0] ace_arvalid;
  logic [NUM_CORES-1:0] ace_arready;
  logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_arid;
  logic [NUM_CORES-1:0][ADDR_W-1:0] ace_araddr;
  logic [NUM_CORES-1:0][7:0] ace_arlen;
  logic [NUM_CORES-1:0][2:0] ace_arsize;
  logic [NUM_CORES-1:0][1:0] ace_arburst;
  logic [NUM_CORES-1:0] ace_arlock;
  logic [NUM_CORES-1:0][3:0] ace_arcache;
  logic [NUM_CORES-1:0][2:0] ace_arprot;
  logic [NUM_CORES-1:0][3:0] ace_arsnoop;
  logic [NUM_CORES-1:0][1:0] ace_ardomain;
  logic [NUM_CORES-1:0][1:0] ace_arbar;
  logic [NUM_CORES-1:0] ace_rvalid;
  logic [NUM_CORES-1:0] ace_rready;
  logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_rid;
  logic [NUM_CORES-1:0][BEAT_W-1:0] ace_rdata;
  logic [NUM_CORES-1:0][3:0] ace_rresp;
  logic [NUM_CORES-1:0] ace_rlast;
  logic [NUM_CORES-1:0] ace_rack;
  logic [NUM_CORES-1:0] ace_awvalid;
  logic [NUM_CORES-1:0] ace_awready;
  logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_awid;
  logic [NUM_CORES-1:0][ADDR_W-1:0] ace_awaddr;
  logic [NUM_CORES-1:0][7:0] ace_awlen;
  logic [NUM_CORES-1:0][2:0] ace_awsize;
  logic [NUM_CORES-1:0][1:0] ace_awburst;
  logic [NUM_CORES-1:0] ace_awlock;
  logic [NUM_CORES-1:0][3:0] ace_awcache;
  logic [NUM_CORES-1:0][2:0] ace_awprot;
  logic [NUM_CORES-1:0][2:0] ace_awsnoop;
  logic [NUM_CORES-1:0][1:0] ace_awdomain;
  logic [NUM_CORES-1:0][1:0] ace_awbar;
  logic [NUM_CORES-1:0] ace_wvalid;
  logic [NUM_CORES-1:0] ace_wready;
  logic [NUM_CORES-1:0][BEAT_W-1:0] ace_wdata;
  logic [NUM_CORES-1:0][BEAT_BYTES-1:0] ace_wstrb;
  logic [NUM_CORES-1:0] ace_wlast;
  logic [NUM_CORES-1:0] ace_bvalid;
  logic [NUM_CORES-1:0] ace_bready;
  logic [NUM_CORES-1:0][ACE_ID_W-1:0] ace_bid;
  logic [NUM_CORES-1:0][1:0] ace_bresp;
  logic [NUM_CORES-1:0] ace_wack;
  logic [NUM_CORES-1:0] ace_acvalid;
  logic [NUM_CORES-1:0] ace_acready;
  logic [NUM_CORES-1:0][ADDR_W-1:0] ace_acaddr;
  logic [NUM_CORES-1:0][3:0] ace_acsnoop;
  logic [NUM_CORES-1:0][2:0] ace_acprot;
  logic [NUM_CORES-1:0] ace_crvalid;
  logic [NUM_CORES-1:0] ace_crready;
  logic [NUM_CORES-1:0][4:0] ace_crresp;
  logic [NUM_CORES-1:0] ace_cdvalid;
  logic [NUM_CORES-1:0] ace_cdready;
  logic [NUM_CORES-1:0][BEAT_W-1:0] ace_cddata;
  logic [NUM_CORES-1:0] ace_cdlast;

  // AXI4 master
  logic mem_arvalid;
  logic mem_arready;
  logic [MEM_ID_W-1:0] mem_arid;
  logic [ADDR_W-1:0] mem_araddr;
  logic [7:0] mem_arlen;
  logic [2:0] mem_arsize;
  logic [1:0] mem_arburst;
  logic [3:0] mem_arcache;
  logic [2:0] mem_arprot;
  logic mem_rvalid;
  logic mem_rready;
  logic [MEM_ID_W-1:0] mem_rid;
  logic [BEAT_W-1:0] mem_rdata;
  logic [1:0] mem_rresp;
  logic mem_rlast;
  logic mem_awvalid;
  logic mem_awready;
  logic [MEM_ID_W-1:0] mem_awid;
  logic [ADDR_W-1:0] mem_awaddr;
  logic [7:0] mem_awlen;
  logic [2:0] mem_awsize;
  logic [1:0] mem_awburst;
  logic [3:0] mem_awcache;
  logic [2:0] mem_awprot;
  logic mem_wvalid;
  logic mem_wready;
  logic [BEAT_W-1:0] mem_wdata;
  logic [BEAT_BYTES-1:0] mem_wstrb;
  logic mem_wlast;
  logic mem_bvalid;
  logic mem_bready;
  logic [MEM_ID_W-1:0] mem_bid;
  logic [1:0] mem_bresp;

  // APB4 and interrupts
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W/8-1:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq_corrected;
  logic irq_uncorrectable;
  logic irq_fatal;
  logic irq_maint;

  fl2_top u_dut (.*);

  fl2_tb_axi_mem u_mem (.*);

  fl2_tb_apb_host u_apb (.*);

  always #6.25 clk = ~clk;

  `include "fl2_tb_env.svh"
  `include "fl2_tb_check.svh"
  `include "fl2_tb_case.svh"
  `include "fl2_tb_selftest.svh"
  `include "random_tests.svh"
  `include "directed.svh"
  `include "ecc.svh"
  `include "reconfig.svh"

  // Test dispatch
  initial begin
    string test_name;
    bit found;

    setup_env();
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    current_test = test_name;
    $display("test %s build %s seed %0d", test_name, BUILD_NAME, test_seed);

    apply_reset(4);
    found = 1'b0;
    if (test_name.len() > 5 && test_name.substr(0, 4) == "case_") begin
      run_case(test_name.substr(5, test_name.len() - 1), found);
    end
    if (!found) run_selftest(test_name, found);
    if (!found) run_random(test_name, found);
    if (!found) run_directed(test_name, found);
    if (!found) run_ecc(test_name, found);
    if (!found) run_reconfig(test_name, found);
    if (!found) begin
      tb_error($sformatf("no test named '%s'", test_name));
    end else if (end_flush) begin
      flush_and_compare();
    end
    finish_test("");
  end

endmodule
