// regs assertion checkers, bound from the testbench
