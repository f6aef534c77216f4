# Data pins only before placement

# Leave out recovery and removal checks until placement has buffered the reset
# nets. Unbuffered, their fanout would draw the whole repair effort.
set ::sta_recovery_removal_checks_enabled 0
puts "data_pins: recovery and removal checks off"
