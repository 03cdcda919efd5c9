fl2_rr_pick.sv
fl2_ingress_read.sv
fl2_ingress_write.sv
fl2_ingress_dispatch.sv
fl2_ingress.sv
