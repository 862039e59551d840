[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top m013_syndrome spb_pkg.sv spb_gf_mul.sv spb_syndrome.sv spb_syndrome_mutant.sv m013_syndrome.sv
prep -top m013_syndrome

[files]
../../../rtl/spb_pkg.sv
../../../rtl/spb_gf_mul.sv
../../../rtl/spb_syndrome.sv
spb_syndrome_mutant.sv $SPB_MUTANT
m013_syndrome.sv
