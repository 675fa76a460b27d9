# Sign-off figures by corner

set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]
puts "Writing the sign-off figures to $signoff_file"

# Count the signal nets and those without wires
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pin_count [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pin_count < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $signoff "==== routing"
puts $signoff "signal nets $signal_nets"
puts $signoff "unrouted nets $unrouted_nets"

# Report the worst setup and hold path of each corner
set failing_limit 20
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts $signoff "==== $corner $check"
    set worst [lindex [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
      -group_path_count 1] 0]
    if {$worst eq ""} {
      puts $signoff "paths 0"
      continue
    }
    puts $signoff [format "worst slack %.4f" [get_property $worst slack]]
    puts $signoff "start [get_full_name [get_property $worst startpoint]]"
    puts $signoff "end [get_full_name [get_property $worst endpoint]]"

    # List the failing endpoints, worst first
    set failing [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
      -slack_max 0 -group_path_count $failing_limit -endpoint_path_count 1]
    foreach path $failing {
      puts $signoff [format "failing %.4f %s %s" [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}

# Record the area figures
puts $signoff "==== area"
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / pow([$block getDbUnitsPerMicron], 2)}]
set cell_area 0.0
set cell_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
}
set cell_area [expr {$cell_area / pow([$block getDbUnitsPerMicron], 2)}]
puts $signoff "cells $cell_count"
puts $signoff [format "cell area %.1f" $cell_area]
puts $signoff [format "core area %.1f" $core_area]
puts $signoff [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]
puts $signoff "==== end"
close $signoff
