+incdir+.
kc_pkg.sv
kc_qr_pkg.sv
kc_rst_sync.sv
kc_fifo.sv
kc_ram_sp.sv
kc_ram_1r1w.sv
kc_rsqrt_table.sv
kc_rsqrt.sv
kc_ring.sv
kc_regs.sv
kc_qr_desc.sv
kc_qr_sched_rr.sv
kc_qr_sched_drr.sv
kc_qr_sched_rec.sv
kc_qr_sched.sv
kc_qr_dma_rd.sv
kc_qr_dma_scan.sv
kc_qr_dma_land.sv
kc_qr_dma_wr.sv
kc_qr_dma.sv
kc_seq_arb.sv
kc_qr_seq_board.sv
kc_qr_seq_slot.sv
kc_qr_pipe.sv
kc_qr_seq_order.sv
kc_qr_seq.sv
kc_qr_gen.sv
kc_qr_rot_lane.sv
kc_qr_rot.sv
kc_qr_rstore.sv
kc_qr_back_step.sv
kc_qr_back.sv
kc_qr.sv
