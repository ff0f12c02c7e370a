+incdir+.
kc_pkg.sv
kc_rst_sync.sv
kc_fifo.sv
kc_ram_sp.sv
kc_rsqrt_table.sv
kc_rsqrt.sv
kc_slot_store.sv
kc_ring.sv
kc_chol_desc.sv
kc_regs.sv
kc_sched.sv
kc_dma_rd.sv
kc_dma_xfer.sv
kc_dma_wr.sv
kc_dma.sv
kc_seq_pkg.sv
kc_seq_fifo2.sv
kc_seq_arb.sv
kc_seq_capture.sv
kc_seq_pass.sv
kc_seq_scale.sv
kc_seq_check.sv
kc_seq.sv
kc_dot_resbuf.sv
kc_dot_unit.sv
kc_scale_lane.sv
kc_dot_array.sv
kc_chol.sv
