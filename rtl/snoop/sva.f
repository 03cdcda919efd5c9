// snoop assertion checkers, bound from the testbench
fl2_snoop_port_sva.sv
fl2_snoop_port_cov.sv
