../../../rtl/kc_pkg.sv
../../../rtl/kc_qr_pkg.sv
../../../rtl/kc_qr_pipe.sv
../../../rtl/kc_qr_back_step.sv
../../../rtl/kc_qr_back.sv
tb_kc_qr_back.sv
