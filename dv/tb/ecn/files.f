rtl/spb_pkg.sv
rtl/spb_cn_pkg.sv
rtl/spb_ecn_sorter.sv
rtl/spb_ecn_turn.sv
rtl/spb_ecn.sv
dv/checkers/spb_ecn_checker.sv
dv/checkers/spb_ecn_sorter_checker.sv
dv/checkers/spb_ecn_bind.sv
dv/checkers/spb_ecn_sorter_out_checker.sv
dv/checkers/spb_ecn_sorter_out_bind.sv
dv/tb/ecn/tb_ecn.sv
dv/model/spb_alg.cpp
