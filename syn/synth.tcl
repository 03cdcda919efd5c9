# Full-size synthesis of one build onto the IHP SG13G2 standard cells at the slow corner

set build $::env(FL2_BUILD)
set out_dir $::env(SYNTH_OUT)
set std_lib $::env(STD_LIB)
set sram_libs [glob -nocomplain $::env(SRAM_LIB_DIR)/RM_IHPSG13_*_slow_1p08V_125C.lib]
if {[llength $sram_libs] == 0} {
  error "no SRAM Liberty files found"
}

foreach lib $sram_libs {
  yosys read_liberty -lib $lib
}
yosys read_liberty -lib $std_lib

yosys read_slang -F rtl/fl2_${build}.f --top fl2_top
yosys hierarchy -check -top fl2_top
yosys synth -top fl2_top -flatten
yosys dfflibmap -liberty $std_lib
yosys abc -liberty $std_lib -D 12500
yosys opt_clean -purge
yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
yosys setundef -zero
yosys splitnets -ports
yosys autoname
yosys opt_clean -purge

yosys tee -o $out_dir/stat.txt stat -liberty $std_lib
yosys write_verilog -noattr -noexpr $out_dir/fl2_top.v
