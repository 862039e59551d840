-f dv/checkers/checkers_common.f
dv/checkers/spb_dma_fifo_checker.sv
dv/checkers/spb_dma_checker.sv
dv/checkers/spb_dma_bind.sv
dv/checkers/spb_ring_cq_checker.sv
dv/checkers/spb_ring_fe_bind.sv
dv/checkers/spb_ring_cq_order_checker.sv
dv/checkers/spb_ring_cq_order_bind.sv
dv/checkers/spb_offload_io_checker.sv
dv/checkers/spb_offload_io_bind.sv
dv/checkers/spb_offload_stream_checker.sv
dv/checkers/spb_offload_stream_bind.sv
dv/checkers/spb_encoder_checker.sv
dv/checkers/spb_encoder_bind.sv
dv/checkers/spb_job_router_checker.sv
dv/checkers/spb_job_router_bind.sv
