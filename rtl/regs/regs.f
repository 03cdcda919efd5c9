fl2_regs.sv
