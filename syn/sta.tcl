# Slow-corner timing of the synthesized netlist at 80 MHz, data pins only
set out_dir $::env(SYNTH_OUT)

read_liberty $::env(STD_LIB)
set sram_cells {}
foreach lib [glob $::env(SRAM_LIB_DIR)/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  read_liberty $lib
  lappend sram_cells [regsub {_slow_1p08V_125C\.lib$} [file tail $lib] {}]
}
read_verilog $out_dir/fl2_top.v
link_design fl2_top

create_clock -name clk -period 12.5 [get_ports clk]
set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set_input_delay 2.5 -clock clk $data_inputs
set_output_delay 2.5 -clock clk [all_outputs]
set_load 0.02 [all_outputs]

# The synchronous reset has no buffer tree before placement, so its fan-out would
# swamp the report. It is timed after clock tree and buffering in the layout flow.
set_false_path -from [get_ports rst_n]

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -digits 3 \
  > $out_dir/paths.txt
report_worst_slack -max -digits 3 > $out_dir/wns.txt
report_tns -digits 3 > $out_dir/tns.txt

# Endpoints under 0.5 ns, or the hundred worst if there are fewer
set ends [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -slack_max 0.5]
set near [llength $ends]
if {$near < 100} {
  set ends [find_timing_paths -path_delay max -group_path_count 100 -endpoint_path_count 1]
}

# Worst path of every register pair, with bit and instance numbers folded, because
# one slow decision usually fails every bit of the registers behind it
set failing 0
set groups [dict create]
foreach path_end $ends {
  if {[get_property $path_end slack] < 0.0} {
    incr failing
  }
  set pins [list [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
  set key [regsub -all {\[[0-9]+\]} [regsub -all {\$_\w+/} $pins /] {[*]}]
  dict lappend groups $key $path_end
}
sta::redirect_file_begin $out_dir/groups.txt
foreach key [lrange [dict keys $groups] 0 29] {
  set members [dict get $groups $key]
  sta::report_line "### endpoints [llength $members]"
  sta::report_path_end [lindex $members 0]
}
sta::redirect_file_end

set handle [open $out_dir/summary.txt w]
puts $handle "failing endpoints $failing"
puts $handle "endpoints under 0.5 ns $near"
puts $handle "registers [llength [all_registers -edge_triggered -cells]]"

# Every macro must be linked to its Liberty model and show its clock-to-output arc
foreach cell [lsort $sram_cells] {
  set instances [get_cells -quiet -filter "ref_name == $cell" *]
  if {[llength $instances] == 0} {
    continue
  }
  puts $handle "macro $cell [llength $instances]"
  report_checks -path_delay max -from $instances -digits 3 > $out_dir/from_$cell.txt
  report_checks -path_delay max -to $instances -digits 3 > $out_dir/to_$cell.txt
}
close $handle
exit
