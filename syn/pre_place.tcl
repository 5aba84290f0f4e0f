# The reset net is one unbuffered net until the resizer builds its tree after
# global placement, so its recovery and removal checks would dominate every
# report. Only data pins are timed in the stages before that.
set ::sta_recovery_removal_checks_enabled 0
