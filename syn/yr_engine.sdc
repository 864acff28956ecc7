# Timing constraints of yr_engine

# Clock at 450 MHz, in picoseconds
set clock_period 2222
set clock_port clk_i
set reset_port rst_ni

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# Time the ports against a virtual clock of the same period. The layout flow gives it the arrival
# of the clock tree at the registers as source latency, as for a neighbour with a tree like this
# one. Against the clock port itself the 5% hold budget of an input falls far short of the tree's
# insertion delay, and hold repair fills the unit with buffers. The latencies are taken again at
# every layout step, and the layout report writes those of the final timing to 6_layout.sdc.
create_clock -name io_clock -period $clock_period

# Port budgets as shares of the period
set input_max [expr {0.20 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.20 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

set data_inputs [list]
foreach port [all_inputs] {
  if {[get_full_name $port] ne $clock_port} {
    lappend data_inputs $port
  }
}

set_input_delay -clock io_clock -max $input_max $data_inputs
set_input_delay -clock io_clock -min $input_min $data_inputs
set_output_delay -clock io_clock -max $output_max [all_outputs]
set_output_delay -clock io_clock -min $output_min [all_outputs]

# Time data pins only. The reset net has no buffer tree before placement, so recovery and removal
# are left untimed here and in the layout steps before the clock tree, whose constraints carry
# this setting on. The layout turns them on from the clock tree to the end (reset_checks.tcl).
set ::sta_recovery_removal_checks_enabled 0
