# Per-corner slack and routed nets after the final extraction, into 6_pnr.rpt

set report_file $::env(REPORTS_DIR)/6_pnr.rpt
set handle [open $report_file w]

# Worst setup and hold slack of each corner, with its path in 6_pnr_paths.rpt
sta::redirect_file_begin $::env(REPORTS_DIR)/6_pnr_paths.rpt
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
      -endpoint_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $handle "slack $corner $check none"
      continue
    }
    set path [lindex $paths 0]
    puts $handle [format "slack %s %s %.3f %s" $corner $check [get_property $path slack] \
      [get_full_name [get_property $path endpoint]]]
    sta::report_line "### $corner $check"
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 -digits 3 \
      -fields {slew cap fanout}
  }
}
sta::redirect_file_end

# Signal nets with two or more pins, and those of them that have a routed wire
set block [ord::get_db_block]
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  } else {
    puts $handle "unrouted [$net getName]"
  }
}
puts $handle "nets $signal_nets routed $routed_nets"

# Macros and logic cells, leaving out fill and decap cells, which have supply pins only
set macros 0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
    continue
  }
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      incr cells
      break
    }
  }
}
puts $handle "instances cells $cells macros $macros"
close $handle
