# Time recovery and removal from the clock tree on

# The reset net has its buffer tree from placement on. Time recovery and removal at the reset pins
# from the clock tree on, so that its repair and that of global routing mend them with setup and
# hold, and the constraints that each later step writes keep the setting.
set ::sta_recovery_removal_checks_enabled 1

# A unit with a larger hold buffer cap takes it in this step too
if {[info exists ::env(HOLD_BUFFER_PERCENT)]} {
  source [file join [file dirname [info script]] hold_buffers.tcl]
}
