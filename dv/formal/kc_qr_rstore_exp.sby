[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 26

[engines]
smtbmc bitwuzla

[script]
prove: read_slang kc_pkg.sv kc_qr_pkg.sv kc_qr_pipe.sv kc_ram_1r1w.sv kc_qr_rstore.sv kc_qr_rstore_exp_check.sv kc_qr_rstore_exp_formal.sv --top kc_qr_rstore_exp_formal
cover: read_slang kc_pkg.sv kc_qr_pkg.sv kc_qr_pipe.sv kc_ram_1r1w.sv kc_qr_rstore.sv kc_qr_rstore_exp_check.sv kc_qr_rstore_exp_formal.sv --top kc_qr_rstore_exp_formal -G Stages=0
prep -top kc_qr_rstore_exp_formal
memory_map
cutpoint w:dut.exp_value_q w:dut.exp_z_q w:dut.exp_half_q?*? w:dut.exp_root_q?1? w:dut.exp_root_sat_q?1? w:dut.exp_recip_all_q?1?

[files]
../../rtl/kc_pkg.sv
../../rtl/kc_qr_pkg.sv
../../rtl/kc_assert.svh
../../rtl/kc_qr_pipe.sv
../../rtl/kc_ram_1r1w.sv
../../rtl/kc_qr_rstore.sv
kc_qr_rstore_exp_check.sv
kc_qr_rstore_exp_formal.sv
