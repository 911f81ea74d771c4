# Leave recovery and removal checks out until the reset nets are buffered.
set ::sta_recovery_removal_checks_enabled 0
