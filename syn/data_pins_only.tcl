# The reset net has no buffers before placement, so its recovery and removal
# checks would only report the unbuffered fanout.
set ::sta_recovery_removal_checks_enabled 0
