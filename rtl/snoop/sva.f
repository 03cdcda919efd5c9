// snoop assertion checkers, bound from the testbench
