[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top m010_vn_engine spb_pkg.sv spb_vn_engine.sv spb_vn_engine_mutant.sv m010_vn_engine.sv
prep -top m010_vn_engine

[files]
../../../rtl/spb_pkg.sv
../../../rtl/spb_vn_engine.sv
spb_vn_engine_mutant.sv $SPB_MUTANT
m010_vn_engine.sv
