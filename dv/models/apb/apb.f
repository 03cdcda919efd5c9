fl2_tb_apb_host.sv
