# Reset pins timed from placement on

# Turn recovery and removal checks on from the placement repair that buffers the
# reset nets. Each stage is a run of its own, and the setting does not pass through
# the constraints that a stage writes.
set ::sta_recovery_removal_checks_enabled 1
puts "reset_pins: recovery and removal checks on"
