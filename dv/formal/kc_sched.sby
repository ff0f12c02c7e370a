[tasks]
small
bmc
cover

[options]
small: mode prove
small: depth 2
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
small: read_slang kc_pkg.sv kc_fifo.sv kc_sched.sv kc_sched_formal.sv --top kc_sched_formal --unroll-limit 20000
bmc: read_slang kc_pkg.sv kc_fifo.sv kc_sched.sv kc_sched_formal.sv --top kc_sched_formal --unroll-limit 20000 -G Invariants=0
cover: read_slang kc_pkg.sv kc_fifo.sv kc_sched.sv kc_sched_formal.sv --top kc_sched_formal --unroll-limit 20000 -G Invariants=0
prep -top kc_sched_formal

[files]
small: kc_pkg.sv ${FORMAL_SMALL_PKG}
bmc: ../../rtl/kc_pkg.sv
cover: ../../rtl/kc_pkg.sv
../../rtl/kc_assert.svh
../../rtl/kc_fifo.sv
../../rtl/kc_sched.sv
kc_sched_formal.sv
