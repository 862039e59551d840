rtl/spb_pkg.sv
rtl/spb_vn_engine.sv
dv/checkers/spb_check_pkg.sv
dv/checkers/spb_vn_checker.sv
dv/checkers/spb_vn_engine_bind.sv
dv/tb/vn_engine/tb_vn_engine.sv
dv/model/spb_alg.cpp
