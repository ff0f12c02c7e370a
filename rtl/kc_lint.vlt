`verilator_config

// assertions sample rst_ni synchronously through disable iff while the logic resets asynchronously
lint_off -rule SYNCASYNCNET
