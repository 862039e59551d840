rtl/spb_pkg.sv
rtl/spb_gf_perm.sv
dv/checkers/spb_check_pkg.sv
dv/checkers/spb_gf_perm_checker.sv
dv/checkers/spb_gf_perm_bind.sv
dv/tb/gf_perm/tb_gf_perm.sv
dv/model/spb_alg.cpp
