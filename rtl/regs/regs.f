fl2_regs.sv
fl2_reconfig.sv
