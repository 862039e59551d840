rtl/spb_pkg.sv
rtl/spb_cn_pkg.sv
rtl/spb_ram_1r1w.sv
rtl/spb_fb_sched_rom.sv
rtl/spb_ecn_sorter.sv
rtl/spb_ecn_turn.sv
rtl/spb_ecn.sv
rtl/spb_fb_rows.sv
rtl/spb_fb_pick.sv
rtl/spb_fb_store.sv
rtl/spb_fb_writeback.sv
rtl/spb_fb_out.sv
rtl/spb_fb_unit.sv
dv/checkers/spb_ecn_checker.sv
dv/checkers/spb_ecn_sorter_checker.sv
dv/checkers/spb_fb_unit_checker.sv
dv/checkers/spb_fb_rows_checker.sv
dv/checkers/spb_fb_store_checker.sv
dv/checkers/spb_fb_out_checker.sv
dv/checkers/spb_ecn_bind.sv
dv/checkers/spb_fb_unit_bind.sv
dv/tb/fb_unit/tb_fb_unit.sv
dv/model/spb_alg.cpp
