# =============================================================================
# out_packet.sby : Inline output packets, one per result and progress
# =============================================================================

# progress is a k-induction proof with the sink and the information bits
# source free to stall in any cycle and up to LIMIT = 128 data beats per
# packet, which covers every count of information bits the result port can
# carry: the last beat of a packet leaves within its data beats plus one
# cycles in which neither stalls. prog_cover reaches that bound with a
# packet of 32 data beats.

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
prog_cover: depth 40
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
progress: smtbmc bitwuzla
prog_cover: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL --top fv_out_packet spb_pkg.sv spb_out_packet.sv fv_out_packet.sv
progress: read_slang -G LIMIT=128 -D FORMAL -D PROGRESS --top fv_out_packet spb_pkg.sv spb_out_packet.sv fv_out_packet.sv
prog_cover: read_slang -G LIMIT=32 -D FORMAL -D PROGRESS --top fv_out_packet spb_pkg.sv spb_out_packet.sv fv_out_packet.sv
cover: read_slang -D FORMAL --top fv_out_packet spb_pkg.sv spb_out_packet.sv fv_out_packet.sv
prep -top fv_out_packet

[files]
../../rtl/spb_pkg.sv
../../rtl/spb_out_packet.sv
fv_out_packet.sv
