rtl/spb_pkg.sv
rtl/spb_ram.sv
rtl/spb_core_fifo.sv
rtl/spb_router_enc.sv
rtl/spb_job_router.sv
dv/checkers/spb_job_router_checker.sv
dv/checkers/spb_job_router_bind.sv
dv/tb/job_router/tb_dec_standin.sv
dv/tb/job_router/tb_enc_standin.sv
dv/tb/job_router/tb_job_router.sv
dv/model/spb_alg.cpp
dv/model/spb_profile.cpp
dv/model/spb_model.cpp
