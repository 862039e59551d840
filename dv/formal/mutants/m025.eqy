# =============================================================================
# m025.eqy : DMA write channel against mutant M025
# =============================================================================

# prove.py fills in $SPB_ROOT and $SPB_MUTANT. The parameters are those of the
# DMA instance.

[gold]
read_slang --top spb_dma_wr_chan -G DEPTH=16 -G LEN_W=16 $SPB_ROOT/rtl/spb_pkg.sv $SPB_ROOT/rtl/spb_dma_wr_chan.sv
prep -top spb_dma_wr_chan

[gate]
read_slang --top spb_dma_wr_chan_mutant -G DEPTH=16 -G LEN_W=16 $SPB_ROOT/rtl/spb_pkg.sv $SPB_MUTANT
prep -top spb_dma_wr_chan_mutant
rename spb_dma_wr_chan_mutant spb_dma_wr_chan

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
