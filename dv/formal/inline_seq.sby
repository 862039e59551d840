# =============================================================================
# inline_seq.sby : Inline jobs to the core, exactly once, in order, in time
# =============================================================================

# progress is a k-induction proof with every port free to stall, aborts and
# failed jobs at any time, JOB_DEPTH = 2, bursts of at most two beats and rate
# recovery returning at most two beats a job: a job is handed to the core
# within BOUND = 11 counted cycles of its acceptance, counting the cycles in
# which every port the sequencer waits on moves. The harness bounds the
# counted cycles still to come from the sequencer state, and that lemma closes
# the induction. prog_cover reaches a wait of 10 counted cycles, so the bound
# is tight.

[tasks]
prove
progress
prog_cover
cover

[options]
prove: mode prove
prove: depth 2
progress: mode prove
progress: depth 2
prog_cover: mode cover
prog_cover: depth 20
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
progress: smtbmc bitwuzla
prog_cover: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL --top fv_inline_seq spb_pkg.sv spb_inline_seq.sv fv_inline_seq.sv
progress: read_slang -D FORMAL -D PROGRESS --top fv_inline_seq spb_pkg.sv spb_inline_seq.sv fv_inline_seq.sv
prog_cover: read_slang -D FORMAL -D PROGRESS --top fv_inline_seq spb_pkg.sv spb_inline_seq.sv fv_inline_seq.sv
cover: read_slang -D FORMAL --top fv_inline_seq spb_pkg.sv spb_inline_seq.sv fv_inline_seq.sv
prep -top fv_inline_seq

[files]
../../rtl/spb_pkg.sv
../../rtl/spb_inline_seq.sv
fv_inline_seq.sv
