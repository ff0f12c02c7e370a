../../../rtl/kc_pkg.sv
../../../rtl/kc_qr_pkg.sv
../../../rtl/kc_qr_pipe.sv
../../../rtl/kc_fifo.sv
../../../rtl/kc_ram_sp.sv
../../../rtl/kc_qr_dma_rd.sv
../../../rtl/kc_qr_dma_scan.sv
../../../rtl/kc_qr_dma_land.sv
../../../rtl/kc_qr_dma_wr.sv
../../../rtl/kc_qr_dma.sv
tb_kc_qr_dma.sv
