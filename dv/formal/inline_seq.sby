# =============================================================================
# inline_seq.sby : Inline jobs to the core, exactly once, in order, in time
# =============================================================================

# progress is a bounded proof to depth 22 with every port free to stall, aborts
# and failed jobs at any time, JOB_DEPTH = 2, bursts of at most two beats and
# rate recovery returning at most two beats a job: a job is handed to the core
# within BOUND = 11 counted cycles of its acceptance, counting the cycles in
# which every port the sequencer waits on moves. prog_cover reaches a wait of
# 10 counted cycles, so the bound is tight at that depth. k-induction does not
# close without lemmas on the sequencer state under aborts, which the harness
# does not have.

[tasks]
prove
progress
prog_cover
cover

[options]
prove: mode prove
prove: depth 2
progress: mode bmc
progress: depth 22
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
