// mem assertion checkers, bound from the testbench
