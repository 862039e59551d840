# =============================================================================
# validate.sby : profile validator run window
# =============================================================================

# The column, record and pivot RAMs are cut, so their read data is free.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --blackboxed-module spb_ram --blackboxed-module spb_ram_1r1w --top fv_validate spb_pkg.sv spb_ram.sv spb_ram_1r1w.sv spb_prof_scan.sv spb_prof_validate.sv spb_prof_validate_checker.sv spb_prof_validate_bind.sv fv_validate_lemmas.sv fv_validate.sv
cutpoint -blackbox
prep -top fv_validate

[files]
../../rtl/spb_pkg.sv
../../rtl/spb_ram.sv
../../rtl/spb_ram_1r1w.sv
../../rtl/spb_prof_scan.sv
../../rtl/spb_prof_validate.sv
../checkers/spb_prof_validate_checker.sv
../checkers/spb_prof_validate_bind.sv
fv_validate_lemmas.sv
fv_validate.sv
