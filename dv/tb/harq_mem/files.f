rtl/spb_pkg.sv
rtl/spb_ram.sv
rtl/spb_burst_buf.sv
rtl/spb_burst_fe.sv
rtl/spb_harq_ctl.sv
rtl/spb_harq_mem.sv
rtl/spb_inline_seq.sv
rtl/spb_rate_rec.sv
rtl/spb_out_packet.sv
rtl/spb_inline_io.sv
dv/checkers/spb_burst_buf_checker.sv
dv/checkers/spb_burst_buf_bind.sv
dv/checkers/spb_harq_ctl_checker.sv
dv/checkers/spb_harq_ctl_bind.sv
dv/checkers/spb_rate_rec_checker.sv
dv/checkers/spb_rate_rec_bind.sv
dv/checkers/spb_inline_io_checker.sv
dv/checkers/spb_inline_io_bind.sv
dv/tb/harq_mem/tb_harq_mem.sv
dv/model/spb_alg.cpp
dv/model/spb_profile.cpp
dv/model/spb_model.cpp
