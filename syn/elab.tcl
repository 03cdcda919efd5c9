# Elaboration checks: no latch, no combinational loop, no undriven or multiply driven net

set build $::env(FL2_BUILD)
set lib_dir $::env(SRAM_LIB_DIR)

foreach lib [glob -nocomplain $lib_dir/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  yosys read_liberty -lib $lib
}
if {[llength [glob -nocomplain $lib_dir/RM_IHPSG13_*_slow_1p08V_125C.lib]] == 0} {
  error "no SRAM Liberty files in $lib_dir"
}

yosys read_slang -F rtl/fl2_${build}.f --top fl2_top
yosys hierarchy -check -top fl2_top
yosys proc
yosys flatten
yosys opt_clean

# Latches and loops
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert

# Undriven nets: the slang frontend ties them to x, so no x constant may remain
set rtlil_file [file join $::env(ELAB_OUT) fl2_top_${build}.il]
yosys write_rtlil $rtlil_file
set handle [open $rtlil_file r]
set undriven [regexp -all -inline -line {^  connect .*\m[0-9]+'[01z]*x[01xz]*\M.*$} [read $handle]]
close $handle
if {[llength $undriven] > 0} {
  puts [join [lrange $undriven 0 19] "\n"]
  error "elab $build: [llength $undriven] connections driven by x"
}

puts "elab $build: clean"
