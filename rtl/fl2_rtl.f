fl2_pkg.sv
if/fl2_ace_if.sv
if/fl2_axi_if.sv
if/fl2_apb_if.sv
if/fl2_req_if.sv
if/fl2_bank_req_if.sv
if/fl2_rsp_if.sv
if/fl2_port_rsp_if.sv
if/fl2_snp_if.sv
if/fl2_hold_if.sv
if/fl2_mem_if.sv
if/fl2_mem_bus_if.sv
if/fl2_array_if.sv
if/fl2_cfg_if.sv
if/fl2_cfg_bus_if.sv
-F mem/mem.f
-F array/array.f
-F ingress/ingress.f
-F snoop/snoop.f
-F bank/bank.f
-F axi/axi.f
-F regs/regs.f
top/fl2_top.sv
