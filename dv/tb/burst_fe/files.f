rtl/spb_pkg.sv
rtl/spb_ram.sv
rtl/spb_burst_buf.sv
rtl/spb_burst_fe.sv
dv/checkers/spb_burst_buf_checker.sv
dv/checkers/spb_burst_buf_bind.sv
dv/tb/burst_fe/tb_burst_fe.sv
dv/model/spb_alg.cpp
dv/model/spb_profile.cpp
dv/model/spb_model.cpp
