// axi assertion checkers, bound from the testbench
