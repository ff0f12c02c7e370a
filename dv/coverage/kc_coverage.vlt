`verilator_config

// cocotb reaches the wrapper signals and the measured tests probe the top level
public_flat_rw -module "kc_chol_tb" -var "*"
public_flat_rw -module "kc_chol" -var "*"

// the weighted-client test watches the issue arbiter's candidates
public_flat_rw -module "kc_seq_arb" -var "*"
