# =============================================================================
# sorter.sby : check-engine sorter result at n_m = 8
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top fv_sorter spb_pkg.sv spb_cn_pkg.sv spb_ecn_sorter.sv spb_ecn_sorter_out_checker.sv spb_ecn_sorter_out_bind.sv fv_sorter.sv
prep -top fv_sorter

[files]
../../rtl/spb_pkg.sv
../../rtl/spb_cn_pkg.sv
../../rtl/spb_ecn_sorter.sv
../checkers/spb_ecn_sorter_out_checker.sv
../checkers/spb_ecn_sorter_out_bind.sv
fv_sorter.sv
