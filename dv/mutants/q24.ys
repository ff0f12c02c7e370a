plugin -i slang

read_slang -DSYNTHESIS -I rtl rtl/kc_pkg.sv rtl/kc_qr_pkg.sv gold/kc_qr_rot_lane.sv --top kc_qr_rot_lane
prep -top kc_qr_rot_lane
memory
rename kc_qr_rot_lane gold
design -stash gold

read_slang -DSYNTHESIS -I rtl rtl/kc_pkg.sv rtl/kc_qr_pkg.sv rtl/kc_qr_rot_lane.sv --top kc_qr_rot_lane
prep -top kc_qr_rot_lane
memory
rename kc_qr_rot_lane gate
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
