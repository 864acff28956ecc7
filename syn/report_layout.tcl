# Layout figures by corner

set report_file $::env(REPORTS_DIR)/6_layout.rpt
set channel [open $report_file w]
set block [ord::get_db_block]

# Count cells and macros, leaving out fill, tap and end cells
set cells 0
set macros 0
set macro_area 0.0
set cell_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {$type eq "CORE"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $channel "design $::env(DESIGN_NICKNAME)"
puts $channel "cells $cells"
puts $channel "macros $macros"
puts $channel [format "cell_area %.1f" $cell_area]
puts $channel [format "macro_area %.1f" $macro_area]

# Find nets other than supplies with two or more pins and no wire, and ask the router's own check
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
  }
}
puts $channel "nets $nets"
puts $channel "unrouted_nets $unrouted"
puts $channel "routed [expr {[design_is_routed -verbose] ? 1 : 0}]"

# Write the constraints as timed here, with the port clock's latencies of this step, and list
# every gap in them
write_sdc $::env(REPORTS_DIR)/6_layout.sdc
check_setup -verbose > $::env(REPORTS_DIR)/6_check_setup.rpt

# Report the worst setup and hold slack at each corner, over every path group, recovery with
# setup and removal with hold
if {!$::sta_recovery_removal_checks_enabled} {
  error "report_layout: recovery and removal are not timed"
}
foreach corner $::env(CORNERS) {
  foreach kind {max min} name {setup hold} {
    set worst ""
    foreach path [find_timing_paths -corner $corner -path_delay $kind -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      puts $channel "${name}_slack $corner none"
    } else {
      puts $channel [format "${name}_slack %s %.1f" $corner $worst]
    }
  }
}
close $channel
puts "layout figures written to $report_file"
