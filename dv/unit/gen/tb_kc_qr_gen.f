../../../rtl/kc_pkg.sv
../../../rtl/kc_qr_pkg.sv
../../../rtl/kc_qr_pipe.sv
../../../rtl/kc_rsqrt_table.sv
../../../rtl/kc_rsqrt.sv
../../../rtl/kc_qr_gen.sv
tb_kc_qr_gen.sv
