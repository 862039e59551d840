# =============================================================================
# elab.ys : elaboration checks run after read_slang
# =============================================================================

hierarchy -check

# -----------------------------------------------------------------------------
# Undriven variables
# -----------------------------------------------------------------------------
# read_slang drives a variable that nothing assigns from a constant x through a
# $buf cell, so check never sees it as undriven. Turn those x bits into $anyseq
# cells and fail on any wire that such a buffer drives.
design -save elaborated
setundef -anyseq
select -set undriven_variables t:$buf %ci1:+[A] %ci1:+[Y] t:$anyseq %i %co1:+[Y] %co1:+[A] t:$buf %i %co1:+[Y] w:* %i
select -assert-none @undriven_variables
design -load elaborated

# -----------------------------------------------------------------------------
# Latches, loops, drivers and initial values
# -----------------------------------------------------------------------------
# read_slang turns an incompletely assigned always_comb into a mux feeding
# itself, so an inferred latch is reported here as a logic loop.
proc
check -assert -nolatches -noinit -force-detailed-loop-check
select -set set_reset_latches t:$sr t:$_SR_*
select -assert-none @set_reset_latches
