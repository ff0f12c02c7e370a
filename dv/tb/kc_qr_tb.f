-F ../../rtl/kc_qr.f
kc_qr_tb.sv
