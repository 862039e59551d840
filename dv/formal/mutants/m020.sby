[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top m020_enc_scan spb_pkg.sv spb_enc_pkg.sv spb_ram.sv spb_gf_mul.sv spb_enc_final.sv spb_enc_scan.sv spb_enc_scan_mutant.sv m020_enc_scan.sv
prep -top m020_enc_scan

[files]
../../../rtl/spb_pkg.sv
../../../rtl/spb_enc_pkg.sv
../../../rtl/spb_ram.sv
../../../rtl/spb_gf_mul.sv
../../../rtl/spb_enc_final.sv
../../../rtl/spb_enc_scan.sv
spb_enc_scan_mutant.sv $SPB_MUTANT
m020_enc_scan.sv
