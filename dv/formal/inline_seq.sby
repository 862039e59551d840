# =============================================================================
# inline_seq.sby : Inline jobs to the core, exactly once, in order, in time
# =============================================================================

# progress is a k-induction proof under a bounded environment (every port
# ready, no abort, bursts of one or two beats, JOB_DEPTH = 2): a job is handed
# to the core at most 8 cycles after its acceptance. With a bound of 7 the
# base case fails at step 11.

[tasks]
prove
progress
cover

[options]
prove: mode prove
prove: depth 2
progress: mode prove
progress: depth 12
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
progress: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL --top fv_inline_seq spb_pkg.sv spb_inline_seq.sv fv_inline_seq.sv
progress: read_slang -D FORMAL -D PROGRESS --top fv_inline_seq spb_pkg.sv spb_inline_seq.sv fv_inline_seq.sv
cover: read_slang -D FORMAL --top fv_inline_seq spb_pkg.sv spb_inline_seq.sv fv_inline_seq.sv
prep -top fv_inline_seq

[files]
../../rtl/spb_pkg.sv
../../rtl/spb_inline_seq.sv
fv_inline_seq.sv
