fl2_sram_1p.sv
fl2_sram_2p.sv
