# =============================================================================
# sorter.sby : check-engine sorter result at n_m = 8
# =============================================================================

# saturate and sat_cover take symbols of GF(256) and let the operand costs
# reach COST_MAX, so the sums of two costs and the compensation saturate.

[tasks]
prove
cover
saturate
sat_cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40
saturate: mode prove
saturate: depth 3
sat_cover: mode cover
sat_cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
saturate: smtbmc bitwuzla
sat_cover: smtbmc yices

[script]
prove: read_slang -D FORMAL --top fv_sorter spb_pkg.sv spb_cn_pkg.sv spb_ecn_sorter.sv spb_ecn_sorter_out_checker.sv spb_ecn_sorter_out_bind.sv fv_sorter.sv
cover: read_slang -D FORMAL --top fv_sorter spb_pkg.sv spb_cn_pkg.sv spb_ecn_sorter.sv spb_ecn_sorter_out_checker.sv spb_ecn_sorter_out_bind.sv fv_sorter.sv
saturate: read_slang -D FORMAL -D SATURATE --top fv_sorter spb_pkg.sv spb_cn_pkg.sv spb_ecn_sorter.sv spb_ecn_sorter_out_checker.sv spb_ecn_sorter_out_bind.sv fv_sorter.sv
sat_cover: read_slang -D FORMAL -D SATURATE --top fv_sorter spb_pkg.sv spb_cn_pkg.sv spb_ecn_sorter.sv spb_ecn_sorter_out_checker.sv spb_ecn_sorter_out_bind.sv fv_sorter.sv
prep -top fv_sorter

[files]
../../rtl/spb_pkg.sv
../../rtl/spb_cn_pkg.sv
../../rtl/spb_ecn_sorter.sv
../checkers/spb_ecn_sorter_out_checker.sv
../checkers/spb_ecn_sorter_out_bind.sv
fv_sorter.sv
