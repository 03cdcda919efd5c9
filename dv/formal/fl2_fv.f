-F ../../rtl/fl2_formal.f
../../rtl/top/fl2_coherence_sva.sv
fl2_fv_sram.sv
fl2_fv_l1.sv
fl2_fv_mem.sv
fl2_fv_top.sv
