# =============================================================================
# ring_cq.sby : completion queues, exactly once and in order
# =============================================================================

# progress is a k-induction proof with every input free within the rules of
# the front end, the core and the write port: rings stop and restart, writes
# fail, and the command, beats and responses stall at will. A ring whose
# oldest record is complete has it written within BOUND = 26 counted cycles
# (the port takes what is offered and returns an owed response) while the
# ring runs with room at CQ_TAIL or with CQ_TAIL at an index written since
# the last base or size write, restarting after its own failed write.
# prog_cover reaches a wait of PEAK = 16 counted cycles and the write of a
# waiting record while CQ_HEAD leaves no room at CQ_TAIL.
#
# prove and progress take the register rules of fv_ring_cq_room: base and
# size writes only while the ring is stopped, and completion rings of 4 to
# 4096 entries. The 2-entry ring is not covered by these proofs.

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
prog_cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
progress: smtbmc bitwuzla
prog_cover: smtbmc yices

[script]
prove: read_slang -D FORMAL --top fv_ring_cq spb_pkg.sv spb_ring_cq.sv fv_ring_cq_lemmas.sv fv_ring_cq_room.sv fv_ring_cq.sv
cover: read_slang -D FORMAL --top fv_ring_cq spb_pkg.sv spb_ring_cq.sv fv_ring_cq_lemmas.sv fv_ring_cq_room.sv fv_ring_cq.sv
progress: read_slang -D FORMAL --top fv_ring_cq_progress spb_pkg.sv spb_ring_cq.sv fv_ring_cq_lemmas.sv fv_ring_cq_room.sv fv_ring_cq_progress.sv
prog_cover: read_slang -D FORMAL --top fv_ring_cq_progress spb_pkg.sv spb_ring_cq.sv fv_ring_cq_lemmas.sv fv_ring_cq_room.sv fv_ring_cq_progress.sv
prove: prep -top fv_ring_cq
cover: prep -top fv_ring_cq
progress: prep -top fv_ring_cq_progress
prog_cover: prep -top fv_ring_cq_progress

[files]
../../rtl/spb_pkg.sv
../../rtl/spb_ring_cq.sv
fv_ring_cq_lemmas.sv
fv_ring_cq_room.sv
fv_ring_cq.sv
fv_ring_cq_progress.sv
