// array assertion checkers, bound from the testbench
fl2_array_ctrl_sva.sv
