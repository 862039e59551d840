# =============================================================================
# inline_seq.sby : Inline jobs to the core, exactly once, in order, in time
# =============================================================================

# progress is a k-induction proof with every port free to stall, aborts and
# failed jobs at any time, JOB_DEPTH = 2 as in the Inline top, and bursts and
# rate recovery outputs of at most 16 beats: a job is handed to the core
# within BOUND = 53 counted cycles of its acceptance, counting the cycles in
# which every port the sequencer waits on moves. A lemma bounds the counted
# cycles still to come from the sequencer state, and closes the induction.
# The induction slows down as the bursts grow, so bursts of full length are
# not proved.
#
# prog_cover runs at the harness defaults of two beats, where the bound is 11,
# and reaches a wait of 10 counted cycles, so the bound is tight there.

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
progress: read_slang -G BURST_BEATS=16 -G RR_BEATS=16 -D FORMAL -D PROGRESS --top fv_inline_seq spb_pkg.sv spb_inline_seq.sv fv_inline_seq.sv
prog_cover: read_slang -D FORMAL -D PROGRESS --top fv_inline_seq spb_pkg.sv spb_inline_seq.sv fv_inline_seq.sv
cover: read_slang -D FORMAL --top fv_inline_seq spb_pkg.sv spb_inline_seq.sv fv_inline_seq.sv
prep -top fv_inline_seq

[files]
../../rtl/spb_pkg.sv
../../rtl/spb_inline_seq.sv
fv_inline_seq.sv
