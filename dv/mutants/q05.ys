plugin -i slang

# kc_qr_drr_env feeds the scheduler the weights that the registers can hold

read_slang -DSYNTHESIS -I rtl rtl/kc_pkg.sv rtl/kc_qr_pkg.sv rtl/kc_qr_sched_rr.sv gold/kc_qr_sched_drr.sv dv/mutants/kc_qr_drr_env.sv --top kc_qr_drr_env
prep -flatten -top kc_qr_drr_env
rename kc_qr_drr_env gold
design -stash gold

read_slang -DSYNTHESIS -I rtl rtl/kc_pkg.sv rtl/kc_qr_pkg.sv rtl/kc_qr_sched_rr.sv rtl/kc_qr_sched_drr.sv dv/mutants/kc_qr_drr_env.sv --top kc_qr_drr_env
prep -flatten -top kc_qr_drr_env
rename kc_qr_drr_env gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_simple -seq 2
equiv_induct
equiv_status -assert
