../../../rtl/kc_pkg.sv
../../../rtl/kc_qr_pkg.sv
../../../rtl/kc_qr_pipe.sv
../../../rtl/kc_qr_rot_lane.sv
../../../rtl/kc_qr_rot.sv
tb_kc_qr_rot.sv
