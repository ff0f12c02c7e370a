-F ../../rtl/kc_chol.f
kc_chol_tb.sv
