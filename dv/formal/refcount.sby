# =============================================================================
# refcount.sby : profile manager reference counts and writers
# =============================================================================

# The edge-table RAMs are cut, so their read data is free, and the validator
# is cut to the run window that validate.sby proves.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --blackboxed-module spb_ram --blackboxed-module spb_ram_1r1w --blackboxed-module spb_prof_validate --top fv_refcount spb_pkg.sv spb_ram.sv spb_ram_1r1w.sv spb_prof_scan.sv spb_prof_validate.sv spb_prof_etab.sv spb_prof_ctl.sv spb_profile_mgr.sv spb_profile_mgr_checker.sv spb_profile_mgr_bind.sv spb_profile_mgr_ref_checker.sv spb_profile_mgr_ref_bind.sv fv_refcount.sv
cutpoint -blackbox
prep -top fv_refcount

[files]
../../rtl/spb_pkg.sv
../../rtl/spb_ram.sv
../../rtl/spb_ram_1r1w.sv
../../rtl/spb_prof_scan.sv
../../rtl/spb_prof_validate.sv
../../rtl/spb_prof_etab.sv
../../rtl/spb_prof_ctl.sv
../../rtl/spb_profile_mgr.sv
../checkers/spb_profile_mgr_checker.sv
../checkers/spb_profile_mgr_bind.sv
../checkers/spb_profile_mgr_ref_checker.sv
../checkers/spb_profile_mgr_ref_bind.sv
fv_refcount.sv
