// top-level assertion checkers, bound from the testbench
fl2_coherence_sva.sv
