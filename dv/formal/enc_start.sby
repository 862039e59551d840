# =============================================================================
# enc_start.sby : encoder scan starts apart from the scan before
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top fv_enc_start spb_pkg.sv spb_enc_pkg.sv spb_ram.sv spb_gf_mul.sv spb_gf_tables.sv spb_enc_info.sv spb_enc_final.sv spb_enc_scan.sv spb_enc_solve.sv spb_enc_pack.sv spb_enc_out.sv spb_encoder.sv fv_enc_start.sv
prep -top fv_enc_start

[files]
../../rtl/spb_pkg.sv
../../rtl/spb_enc_pkg.sv
../../rtl/spb_ram.sv
../../rtl/spb_gf_mul.sv
../../rtl/spb_gf_tables.sv
../../rtl/spb_enc_info.sv
../../rtl/spb_enc_final.sv
../../rtl/spb_enc_scan.sv
../../rtl/spb_enc_solve.sv
../../rtl/spb_enc_pack.sv
../../rtl/spb_enc_out.sv
../../rtl/spb_encoder.sv
fv_enc_start.sv
