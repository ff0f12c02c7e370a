../../../rtl/kc_pkg.sv
../../../rtl/kc_dot_resbuf.sv
../../../rtl/kc_dot_unit.sv
../../../rtl/kc_scale_lane.sv
../../../rtl/kc_dot_array.sv
