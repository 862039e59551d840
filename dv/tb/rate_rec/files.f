rtl/spb_pkg.sv
rtl/spb_rate_rec.sv
dv/checkers/spb_rate_rec_checker.sv
dv/checkers/spb_rate_rec_bind.sv
dv/tb/rate_rec/tb_rate_rec.sv
dv/model/spb_alg.cpp
dv/model/spb_profile.cpp
dv/model/spb_model.cpp
