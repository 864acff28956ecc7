# Register-file placement of yr_fork_cow

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Collect the macros in name order
set macros [list]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]
if {[llength $macros] != 4} {
  error "fork_cow_macros.tcl: expected 4 register-file macros, found [llength $macros]"
}

# Size the column of two pairs
set master [[lindex $macros 0 1] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
set back_gap 0.64
set pair_gap [expr {2.0 * $halo_y}]

# Centre the column in the core
set core [$block getCoreArea]
set center_x [expr {([$core xMin] + [$core xMax]) / 2.0 / $dbu}]
set center_y [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu}]
set left_x [expr {$center_x - $width - $back_gap / 2.0}]
set right_x [expr {$center_x + $back_gap / 2.0}]
set upper_y [expr {$center_y + $pair_gap / 2.0}]
set lower_y [expr {$center_y - $pair_gap / 2.0 - $height}]

# Place each pair back to back, pins of the left tile facing left and of the right tile facing
# right. The register files have every signal pin on one M4 edge, 24 nm from the ends of their own
# M4 power rails. Where two pin edges faced each other across a narrow channel, the router ran out
# of M4 exits and dropped vias into the pins, which broke the rails' end-of-line spacing.
set places [list \
  [list $left_x $upper_y R0] \
  [list $right_x $upper_y MY] \
  [list $left_x $lower_y R0] \
  [list $right_x $lower_y MY]]
foreach entry $macros place $places {
  lassign $entry name inst
  lassign $place x y orientation
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
}

# Keep cells off the pin edge by the halo width and off the ends by the halo height
foreach entry $macros place $places {
  set inst [lindex $entry 1]
  set orientation [lindex $place 2]
  set box [$inst getBBox]
  set pin_side [expr {round($halo_x * $dbu)}]
  set ends [expr {round($halo_y * $dbu)}]
  if {$orientation eq "R0"} {
    set x_low [expr {[$box xMin] - $pin_side}]
    set x_high [$box xMax]
  } else {
    set x_low [$box xMin]
    set x_high [expr {[$box xMax] + $pin_side}]
  }
  set blockage [odb::dbBlockage_create $block $x_low [expr {[$box yMin] - $ends}] \
    $x_high [expr {[$box yMax] + $ends}] $inst]
  $blockage setSoft
  puts "fork_cow_macros.tcl: [$inst getName] $orientation at\
    [format {%.3f %.3f} [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}]]"
}
