../../../rtl/kc_pkg.sv
../../../rtl/kc_qr_pkg.sv
../../../rtl/kc_qr_pipe.sv
../../../rtl/kc_ram_1r1w.sv
../../../rtl/kc_qr_rstore.sv
../../gls/fakeregfile_128x64.sv
tb_kc_qr_rstore.sv
