# Elaboration checks: no latch, no combinational loop, no undriven or multiply driven net
yosys -import

set build $::env(FL2_BUILD)
set lib_dir $::env(SRAM_LIB_DIR)

foreach lib [glob -nocomplain $lib_dir/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  read_liberty -lib $lib
}
if {[llength [glob -nocomplain $lib_dir/RM_IHPSG13_*_slow_1p08V_125C.lib]] == 0} {
  error "no SRAM Liberty files in $lib_dir"
}

read_slang -F rtl/fl2_${build}.f --top fl2_top
hierarchy -check -top fl2_top
proc
flatten
opt_clean

# Latches and loops
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
check -assert

puts "elab $build: clean"
