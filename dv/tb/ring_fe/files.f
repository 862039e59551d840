rtl/spb_pkg.sv
rtl/spb_rst_sync.sv
rtl/spb_ram_1r1w.sv
rtl/spb_harq_ctl.sv
rtl/spb_rate_rec.sv
rtl/spb_dma_rd_chan.sv
rtl/spb_dma_wr_chan.sv
rtl/spb_dma.sv
rtl/spb_ring_cq.sv
rtl/spb_ring_fe.sv
rtl/spb_offload_queue.sv
rtl/spb_offload_stream.sv
rtl/spb_offload_abort.sv
rtl/spb_offload_seq.sv
rtl/spb_offload_cpl.sv
rtl/spb_offload_io.sv
dv/checkers/spb_harq_ctl_checker.sv
dv/checkers/spb_harq_ctl_bind.sv
dv/checkers/spb_rate_rec_checker.sv
dv/checkers/spb_rate_rec_bind.sv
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
dv/tb/ring_fe/tb_ring_fe.sv
dv/model/spb_alg.cpp
dv/model/spb_profile.cpp
dv/model/spb_model.cpp
