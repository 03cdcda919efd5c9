`verilator_config
// Waivers for Verilator -Wall, each with its reason

// Interface and package files hold several declarations, so names never match files
lint_off -rule DECLFILENAME -file "*rtl/if/*"
lint_off -rule DECLFILENAME -file "*rtl/fl2_pkg.sv"

// Behavioural SRAM macro models belong to the testbench and keep the macros' pin names
lint_off -file "*dv/models/sram/*"

// The package keeps protocol constants for every unit and field helpers that take a
// whole address, so some constants and address bits are unused in a given build
lint_off -rule UNUSEDPARAM -file "*rtl/fl2_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fl2_pkg.sv"

// ACE and APB attributes the block ignores (lock, cache, protection, WLAST and CDLAST,
// whose beat counts are known, APB byte address bits) stay on the ports
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/fl2_ace_if.sv" -match "*arlock*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/fl2_ace_if.sv" -match "*arcache*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/fl2_ace_if.sv" -match "*arprot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/fl2_ace_if.sv" -match "*awlock*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/fl2_ace_if.sv" -match "*awcache*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/fl2_ace_if.sv" -match "*awprot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/fl2_ace_if.sv" -match "*'wlast'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/fl2_ace_if.sv" -match "*cdlast*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/fl2_apb_if.sv" -match "*pprot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/fl2_apb_if.sv" -match "*paddr*"

// The tag match reads the set ways of the MSHR lookup and the way of an internal pass,
// and only the bound checker reads set_any, so the decision leaves those fields alone
lint_off -rule UNUSEDSIGNAL -file "*rtl/bank/fl2_bank_decide.sv" -match "*'p1_cam'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bank/fl2_bank_decide.sv" -match "*'p1_info'*"
