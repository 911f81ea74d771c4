# Recovery and removal checks on, whatever the default.
set ::sta_recovery_removal_checks_enabled 1
