# =============================================================================
# ring_cq.sby : completion queues, exactly once and in order
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top fv_ring_cq spb_pkg.sv spb_ring_cq.sv fv_ring_cq_lemmas.sv fv_ring_cq.sv
prep -top fv_ring_cq

[files]
../../rtl/spb_pkg.sv
../../rtl/spb_ring_cq.sv
fv_ring_cq_lemmas.sv
fv_ring_cq.sv
