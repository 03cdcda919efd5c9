fl2_axi_master.sv
