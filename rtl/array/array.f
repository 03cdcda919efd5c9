fl2_secded_pkg.sv
fl2_secded_enc.sv
fl2_secded_dec.sv
fl2_array_ctrl.sv
