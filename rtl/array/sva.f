// array assertion checkers, bound from the testbench
