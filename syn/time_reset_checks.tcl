# recovery and removal checks on from the clock tree to sign-off
set ::sta_recovery_removal_checks_enabled 1
puts "recovery and removal checks on"
