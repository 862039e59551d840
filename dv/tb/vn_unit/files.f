rtl/spb_pkg.sv
rtl/spb_vn_engine.sv
rtl/spb_vn_chain.sv
rtl/spb_vn_merge.sv
rtl/spb_vn_unit.sv
dv/checkers/spb_check_pkg.sv
dv/checkers/spb_vn_checker.sv
dv/checkers/spb_vn_engine_bind.sv
dv/checkers/spb_vn_unit_checker.sv
dv/checkers/spb_vn_unit_bind.sv
dv/tb/vn_unit/tb_vn_unit.sv
dv/model/spb_alg.cpp
