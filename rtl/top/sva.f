// top-level assertion checkers, bound from the testbench
fl2_coherence_sva.sv
fl2_top_cov.sv
