[options]
mode prove

[engines]
abc pdr

[script]
plugin -i slang
read_slang -DSYNTHESIS -I . kc_pkg.sv kc_qr_pkg.sv kc_seq_arb.sv kc_qr_seq_board.sv gold_kc_qr_seq_slot.sv --top kc_qr_seq_slot
prep -flatten -top kc_qr_seq_slot
memory -nomap
rename kc_qr_seq_slot gold
design -stash gold
read_slang -DSYNTHESIS -I . kc_pkg.sv kc_qr_pkg.sv kc_seq_arb.sv kc_qr_seq_board.sv kc_qr_seq_slot.sv --top kc_qr_seq_slot
prep -flatten -top kc_qr_seq_slot
memory -nomap
rename kc_qr_seq_slot gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
async2sync
# both copies leave reset together, and registers without a reset start from zero in both
sim -clock in_clk_i -resetn in_rst_ni -rstlen 1 -n 1 -w miter
setundef -zero -init

[files]
rtl/kc_assert.svh
rtl/kc_pkg.sv
rtl/kc_qr_pkg.sv
rtl/kc_seq_arb.sv
rtl/kc_qr_seq_board.sv
rtl/kc_qr_seq_slot.sv
gold_kc_qr_seq_slot.sv gold/kc_qr_seq_slot.sv
