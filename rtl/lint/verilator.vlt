`verilator_config
// Waivers for Verilator -Wall, each with its reason

// Interface and package files hold several declarations, so names never match files
lint_off -rule DECLFILENAME -file "*/rtl/if/*"
lint_off -rule DECLFILENAME -file "*/rtl/fl2_pkg.sv"

// Behavioural SRAM macro models belong to the testbench and keep the macros' pin names
lint_off -file "*/dv/models/sram/*"
