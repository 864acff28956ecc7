# Leave recovery and removal untimed

# The reset net has no buffer tree before placement, so its slews would hide every other path.
set ::sta_recovery_removal_checks_enabled 0
