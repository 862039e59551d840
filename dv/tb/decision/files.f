rtl/spb_pkg.sv
rtl/spb_decision.sv
dv/checkers/spb_check_pkg.sv
dv/checkers/spb_decision_checker.sv
dv/checkers/spb_decision_bind.sv
dv/tb/decision/tb_decision.sv
dv/model/spb_alg.cpp
