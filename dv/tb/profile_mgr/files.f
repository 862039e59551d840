rtl/spb_pkg.sv
rtl/spb_ram.sv
rtl/spb_ram_1r1w.sv
rtl/spb_rst_sync.sv
rtl/spb_regs.sv
rtl/spb_prof_scan.sv
rtl/spb_prof_validate.sv
rtl/spb_prof_etab.sv
rtl/spb_prof_ctl.sv
rtl/spb_profile_mgr.sv
dv/checkers/spb_regs_checker.sv
dv/checkers/spb_regs_bind.sv
dv/checkers/spb_profile_mgr_checker.sv
dv/checkers/spb_profile_mgr_bind.sv
dv/checkers/spb_profile_mgr_ref_checker.sv
dv/checkers/spb_profile_mgr_ref_bind.sv
dv/checkers/spb_prof_validate_checker.sv
dv/checkers/spb_prof_validate_bind.sv
dv/checkers/spb_prof_scan_checker.sv
dv/checkers/spb_prof_scan_bind.sv
dv/tb/profile_mgr/tb_profile_mgr.sv
dv/model/spb_alg.cpp
dv/model/spb_profile.cpp
dv/model/spb_model.cpp
