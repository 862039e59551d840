[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top m027_output spb_pkg.sv spb_core_pkg.sv spb_output.sv spb_output_mutant.sv m027_output.sv
prep -top m027_output

[files]
../../../rtl/spb_pkg.sv
../../../rtl/spb_core_pkg.sv
../../../rtl/spb_output.sv
spb_output_mutant.sv $SPB_MUTANT
m027_output.sv
