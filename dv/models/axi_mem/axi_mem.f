fl2_tb_axi_mem_pkg.sv
fl2_tb_axi_mem.sv
