# Synthesis of one module for ASAP7 at the slow corner

# Take the arguments
lassign $argv top file_list sdc_file out_dir threads memory_bits defines parameters
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# Read the standard cells first, which set the time unit, then the RAM macros
foreach group {AO INVBUF OA SEQ SIMPLE} {
  set pattern [expr {$group eq "SEQ" ? "asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib" : "asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz"}]
  read_liberty [lindex [lsort [glob $lib_dir/$pattern]] 0]
}
set macros [list]
set sources [list]
set channel [open $file_list]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "rtl/macros/*" $line]} {
    lappend macros [file rootname [file tail $line]]
  } elseif {[lsearch -exact $sources $line] < 0} {
    lappend sources $line
  }
}
close $channel
foreach macro [lsort -unique $macros] {
  read_liberty $lib_dir/$macro.lib
}

set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads
set_memory_limit $memory_bits
set_design_rules -same_polarity
set define_args [list]
foreach define $defines {
  lappend define_args -define $define
}
foreach parameter $parameters {
  lappend define_args -parameter $parameter
}
read_rtl -top $top -include rtl/include -ignore_assertions {*}$define_args $sources
read_sdc $sdc_file

# Aim at 92% of the period. Timed with ideal clocks and wires by fan-out, the slice multipliers
# come out 100 to 170 ps later than by the estimate of the layout, so a build that only just
# meets the estimate misses there.
set_layout_estimate -figures {aim 0.92}

# Build, keeping the stage files that guide the equivalence check
file mkdir $out_dir
synthesize -profile -stages $out_dir/stages

# Write the netlist and the reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_estimate -path_count 20 > $out_dir/estimate.rpt
report_checks -path_count 1 -digits 1 > $out_dir/worst_path.rpt
report_checks -path_count 5000 -format end -digits 1 > $out_dir/endpoints.rpt
report_self_check > $out_dir/self_check.rpt

# List the macro instances
set channel [open $out_dir/macros.rpt w]
foreach cell [get_cells -quiet -filter "is_macro == true" *] {
  puts $channel "[get_property $cell ref_name] [get_full_name $cell]"
}
close $channel

# Find the worst endpoint of each unit, named by the first level of the flat names
set endpoints [all_registers -data_pins]
foreach cell [get_cells -quiet -filter "is_macro == true" *] {
  foreach pin [get_pins -quiet -of_objects $cell -filter "direction == input"] {
    lappend endpoints $pin
  }
}
foreach pin [concat $endpoints [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set name [get_full_name $pin]
  if {![regexp {^([^./]+)[.]} $name -> unit]} {
    set unit (top)
  }
  if {![info exists worst($unit)] || $slack < [lindex $worst($unit) 0]} {
    set worst($unit) [list $slack $pin $name]
  }
}
set channel [open $out_dir/units.rpt w]
foreach unit [lsort [array names worst]] {
  puts $channel [format "%-24s %10.1f %s" $unit [lindex $worst($unit) 0] [lindex $worst($unit) 2]]
}
close $channel
unset endpoints
set worst_pins [list]
foreach unit [array names worst] {
  lappend worst_pins [lindex $worst($unit) 1]
}
report_checks -path_count [llength $worst_pins] -digits 1 -to $worst_pins > $out_dir/unit_paths.rpt
