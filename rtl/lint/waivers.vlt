`verilator_config

// Assertions sample rst_ni in disable iff, beside the asynchronous reset of the flops
lint_off -rule SYNCASYNCNET

// Package helpers take the whole configuration struct and read only some of its fields
lint_off -rule UNUSEDSIGNAL -file "*/cur_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cur_pkg.sv"

// The generated top of the unit wrappers' lint leaves every port of the wrappers open
lint_off -rule PINMISSING -file "*/lint/cur_units_*.sv"
