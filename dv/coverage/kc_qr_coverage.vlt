`verilator_config

// cocotb reaches the wrapper signals
public_flat_rw -module "kc_qr_tb" -var "*"

// the traffic tests watch the scheduler's binds and the sequencer's job ends
public_flat_rw -module "kc_qr_sched" -var "bind_*"
public_flat_rw -module "kc_qr_seq" -var "job_end_*"

// and the record unit's job ends and write completions
public_flat_rw -module "kc_qr_sched_rec" -var "job_end_*"
public_flat_rw -module "kc_qr_sched_rec" -var "wr_done_*"
