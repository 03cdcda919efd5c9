fl2_snoop_port.sv
