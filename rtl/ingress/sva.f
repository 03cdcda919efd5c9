// ingress assertion checkers, bound from the testbench
fl2_ingress_sva.sv
