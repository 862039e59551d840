rtl/spb_pkg.sv
rtl/spb_former_pkg.sv
rtl/spb_ram.sv
rtl/spb_gf_tables.sv
rtl/spb_former_gearbox.sv
rtl/spb_former_half_sort.sv
rtl/spb_former_front.sv
rtl/spb_former_lane.sv
rtl/spb_former_collect.sv
rtl/spb_sym_former.sv
dv/checkers/spb_check_pkg.sv
dv/checkers/spb_gf_tables_checker.sv
dv/checkers/spb_gf_tables_bind.sv
dv/checkers/spb_sym_former_checker.sv
dv/checkers/spb_former_lane_checker.sv
dv/checkers/spb_sym_former_bind.sv
dv/tb/sym_former/tb_sym_former.sv
dv/model/spb_alg.cpp
