[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top m017_rate_rec spb_pkg.sv spb_rate_rec.sv spb_rate_rec_mutant.sv m017_rate_rec.sv
prep -top m017_rate_rec

[files]
../../../rtl/spb_pkg.sv
../../../rtl/spb_rate_rec.sv
spb_rate_rec_mutant.sv $SPB_MUTANT
m017_rate_rec.sv
