// regs assertion checkers, bound from the testbench
fl2_regs_sva.sv
fl2_reconfig_cov.sv
