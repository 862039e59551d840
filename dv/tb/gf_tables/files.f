rtl/spb_pkg.sv
rtl/spb_ram.sv
rtl/spb_gf_tables.sv
dv/checkers/spb_gf_tables_checker.sv
dv/checkers/spb_gf_tables_bind.sv
dv/tb/gf_tables/tb_gf_tables.sv
dv/model/spb_alg.cpp
