// ingress assertion checkers, bound from the testbench
