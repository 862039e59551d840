# =============================================================================
# out_packet.sby : Inline output packets, one per result and progress
# =============================================================================

# progress is a k-induction proof under a bounded environment (sink always
# ready, at most LIMIT = 4 data beats per packet): a packet ends at most 5
# cycles after its result is taken.

[tasks]
prove
progress
cover

[options]
prove: mode prove
prove: depth 2
progress: mode prove
progress: depth 3
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
progress: smtbmc bitwuzla
cover: smtbmc yices

[script]
progress: read_slang -D FORMAL -D PROGRESS --top fv_out_packet spb_pkg.sv spb_out_packet.sv fv_out_packet.sv
prove: read_slang -D FORMAL --top fv_out_packet spb_pkg.sv spb_out_packet.sv fv_out_packet.sv
cover: read_slang -D FORMAL --top fv_out_packet spb_pkg.sv spb_out_packet.sv fv_out_packet.sv
prep -top fv_out_packet

[files]
../../rtl/spb_pkg.sv
../../rtl/spb_out_packet.sv
fv_out_packet.sv
