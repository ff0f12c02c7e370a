`verilator_config

// assertions sample rst_ni synchronously through disable iff while the logic resets asynchronously
lint_off -rule SYNCASYNCNET

// the packages also carry register offsets and limits for the software view and the testbench,
// and each unit uses only some of their constants
lint_off -rule UNUSEDPARAM -file "*kc_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*kc_qr_pkg.sv"

// the sequencer's checker reads only the fields of each event that its properties need
lint_off -rule UNUSEDSIGNAL -file "*kc_seq_check.sv"
