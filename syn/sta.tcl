# Slow-corner timing of the synthesized netlist at 80 MHz, data pins only
set out_dir $::env(SYNTH_OUT)

read_liberty $::env(STD_LIB)
foreach lib [glob $::env(SRAM_LIB_DIR)/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  read_liberty $lib
}
read_verilog $out_dir/fl2_top.v
link_design fl2_top

create_clock -name clk -period 12.5 [get_ports clk]
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set_input_delay 2.5 -clock clk $data_inputs
set_output_delay 2.5 -clock clk [all_outputs]
set_load 0.02 [all_outputs]

# The synchronous reset has no buffer tree before placement, so its fan-out would
# swamp the report; it is timed after clock tree and buffering in the layout flow.
set_false_path -from [get_ports rst_n]

report_checks -path_delay max -group_path_count 10 -digits 3 > $out_dir/paths.txt
report_worst_slack -max -digits 3 > $out_dir/wns.txt
report_tns -digits 3 > $out_dir/tns.txt
exit
