rtl/spb_pkg.sv
rtl/spb_gf_mul.sv
rtl/spb_syndrome.sv
dv/checkers/spb_check_pkg.sv
dv/checkers/spb_syndrome_checker.sv
dv/checkers/spb_syndrome_bind.sv
dv/tb/syndrome/tb_syndrome.sv
dv/model/spb_alg.cpp
