[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top m025_dma_wr_chan spb_pkg.sv spb_dma_wr_chan.sv spb_dma_wr_chan_mutant.sv m025_dma_wr_chan.sv
prep -top m025_dma_wr_chan

[files]
../../../rtl/spb_pkg.sv
../../../rtl/spb_dma_wr_chan.sv
spb_dma_wr_chan_mutant.sv $SPB_MUTANT
m025_dma_wr_chan.sv
