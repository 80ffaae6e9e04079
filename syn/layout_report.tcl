# Sign-off figures of a routed unit, in sections that the layout check reads

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  set parasitics extracted
} else {
  estimate_parasitics -placement
  set parasitics estimated
}

set report [open $::env(REPORTS_DIR)/csl_signoff.rpt w]
set block [ord::get_db_block]

# Size
set cells 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $report "== size"
puts $report "cells $cells"
puts $report [format "area %.1f" $area]
puts $report "parasitics $parasitics"

# Routing
# A net with two or more pins and no wire is counted as unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "== routing"
puts $report "unrouted $unrouted"

# Slack by corner
close $report
set path $::env(REPORTS_DIR)/csl_signoff.rpt
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set report [open $path a]
    puts $report "== $check $corner"
    close $report
    report_checks -path_delay $delay -corner $corner -format slack_only -digits 1 >> $path
  }
}

# Clock insertion delay by corner, which the min port delays of the SDC assume
foreach corner $::env(CORNERS) {
  set report [open $path a]
  puts $report "== clock latency $corner"
  close $report
  report_clock_latency -corner $corner -digits 1 >> $path
}
