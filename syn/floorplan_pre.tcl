# the reset net stays one unbuffered tree until placement buffers it, so the floorplan repair and report
# time data pins only, and recovery and removal are checked from placement on
set ::sta_recovery_removal_checks_enabled 0
