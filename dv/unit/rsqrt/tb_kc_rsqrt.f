../../../rtl/kc_pkg.sv
../../../rtl/kc_rsqrt_table.sv
../../../rtl/kc_rsqrt.sv
tb_kc_rsqrt.sv
