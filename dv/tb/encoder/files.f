rtl/spb_pkg.sv
rtl/spb_enc_pkg.sv
rtl/spb_ram.sv
rtl/spb_gf_mul.sv
rtl/spb_gf_tables.sv
rtl/spb_enc_info.sv
rtl/spb_enc_final.sv
rtl/spb_enc_scan.sv
rtl/spb_enc_solve.sv
rtl/spb_enc_pack.sv
rtl/spb_enc_out.sv
rtl/spb_encoder.sv
dv/checkers/spb_gf_tables_checker.sv
dv/checkers/spb_gf_tables_bind.sv
dv/checkers/spb_encoder_checker.sv
dv/checkers/spb_encoder_bind.sv
dv/tb/encoder/tb_encoder.sv
dv/model/spb_alg.cpp
dv/model/spb_profile.cpp
dv/model/spb_model.cpp
