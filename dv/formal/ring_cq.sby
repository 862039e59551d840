# =============================================================================
# ring_cq.sby : completion queues, exactly once and in order
# =============================================================================

# progress is a k-induction proof under a bounded environment (rings
# running, room in every completion ring, no failed write, each write
# handshake and each response at most one cycle late): a ring with a
# complete record has its write issued at most 28 cycles after it became
# ready, and at most 15 cycles plus the stalls seen at any latency up to
# that. The prog_cover task reaches a wait of 27 cycles, so the bound is
# tight.

[tasks]
prove
cover
progress
prog_cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24
progress: mode prove
progress: depth 2
prog_cover: mode cover
prog_cover: depth 48

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
progress: smtbmc bitwuzla
prog_cover: smtbmc yices

[script]
prove: read_slang -D FORMAL --top fv_ring_cq spb_pkg.sv spb_ring_cq.sv fv_ring_cq_lemmas.sv fv_ring_cq.sv
cover: read_slang -D FORMAL --top fv_ring_cq spb_pkg.sv spb_ring_cq.sv fv_ring_cq_lemmas.sv fv_ring_cq.sv
progress: read_slang -D FORMAL --top fv_ring_cq_progress spb_pkg.sv spb_ring_cq.sv fv_ring_cq_progress.sv
prog_cover: read_slang -D FORMAL --top fv_ring_cq_progress spb_pkg.sv spb_ring_cq.sv fv_ring_cq_progress.sv
prove: prep -top fv_ring_cq
cover: prep -top fv_ring_cq
progress: prep -top fv_ring_cq_progress
prog_cover: prep -top fv_ring_cq_progress

[files]
../../rtl/spb_pkg.sv
../../rtl/spb_ring_cq.sv
fv_ring_cq_lemmas.sv
fv_ring_cq.sv
fv_ring_cq_progress.sv
