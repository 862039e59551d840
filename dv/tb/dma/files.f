rtl/spb_pkg.sv
rtl/spb_rst_sync.sv
rtl/spb_ram_1r1w.sv
rtl/spb_dma_rd_chan.sv
rtl/spb_dma_wr_chan.sv
rtl/spb_dma.sv
dv/checkers/spb_dma_fifo_checker.sv
dv/checkers/spb_dma_checker.sv
dv/checkers/spb_dma_bind.sv
dv/tb/dma/tb_dma.sv
dv/model/spb_alg.cpp
