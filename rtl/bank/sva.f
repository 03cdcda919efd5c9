// bank assertion checkers, bound from the testbench
