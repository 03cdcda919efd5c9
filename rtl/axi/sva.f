// axi assertion checkers, bound from the testbench
fl2_axi_master_sva.sv
