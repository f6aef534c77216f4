`verilator_config

// Count lines and branches of the RTL only
// The cover properties and covergroups of the cover modules are still counted.
coverage_off -file "dv/tb/*"
coverage_off -file "dv/coverage/*"
coverage_off -file "formal/*"
coverage_off -file "*/verilated_std.sv"
