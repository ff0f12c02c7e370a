plugin -i slang

read_slang -DSYNTHESIS -I rtl rtl/kc_pkg.sv rtl/kc_fifo.sv gold/kc_dma_rd.sv --top kc_dma_rd
prep -top kc_dma_rd
rename kc_dma_rd gold
design -stash gold

read_slang -DSYNTHESIS -I rtl rtl/kc_pkg.sv rtl/kc_fifo.sv rtl/kc_dma_rd.sv --top kc_dma_rd
prep -top kc_dma_rd
rename kc_dma_rd gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct
equiv_status -assert
