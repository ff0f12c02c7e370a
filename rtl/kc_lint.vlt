`verilator_config

// assertions sample rst_ni synchronously through disable iff while the logic resets asynchronously
lint_off -rule SYNCASYNCNET

// the package also carries register offsets and limits for the software view and the testbench
lint_off -rule UNUSEDPARAM -file "*kc_pkg.sv"
