fl2_regs.sv
fl2_reconfig.sv
fl2_err_log.sv
fl2_regs_err.sv
