# Sign-off figures of one unit, after extraction of the routed layout

set report_file [open $::env(REPORTS_DIR)/gmb_signoff.rpt w]

proc section {handle name value} {
  puts $handle [format "%-10s %s" $name $value]
}

# Cells and macros
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] eq "CORE"} {
    incr cells
  }
}
section $report_file cells $cells
section $report_file macros $macros

set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "CORE" || [$master isBlock]} {
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  }
}
section $report_file area [format "%.1f" $area]

# Worst slack per corner
foreach corner $::env(CORNERS) {
  section $report_file "setup_$corner" [format "%.1f" [worst_slack -max -corner $corner]]
  section $report_file "hold_$corner" [format "%.1f" [worst_slack -min -corner $corner]]
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
section $report_file unrouted $unrouted

close $report_file
