# =============================================================================
# out_packet.sby : Inline output packets, one per result and progress
# =============================================================================

# progress is a k-induction proof with the sink and the information bits
# source free to stall in any cycle and up to LIMIT = 4 data beats per
# packet: the last beat of a packet leaves within its data beats plus one
# cycles in which neither stalls. prog_cover reaches that bound.

[tasks]
prove
progress
prog_cover
cover

[options]
prove: mode prove
prove: depth 2
progress: mode prove
progress: depth 3
prog_cover: mode cover
prog_cover: depth 12
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
progress: smtbmc bitwuzla
prog_cover: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL --top fv_out_packet spb_pkg.sv spb_out_packet.sv fv_out_packet.sv
progress: read_slang -D FORMAL -D PROGRESS --top fv_out_packet spb_pkg.sv spb_out_packet.sv fv_out_packet.sv
prog_cover: read_slang -D FORMAL -D PROGRESS --top fv_out_packet spb_pkg.sv spb_out_packet.sv fv_out_packet.sv
cover: read_slang -D FORMAL --top fv_out_packet spb_pkg.sv spb_out_packet.sv fv_out_packet.sv
prep -top fv_out_packet

[files]
../../rtl/spb_pkg.sv
../../rtl/spb_out_packet.sv
fv_out_packet.sv
