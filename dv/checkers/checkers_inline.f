-f dv/checkers/checkers_common.f
dv/checkers/spb_burst_buf_checker.sv
dv/checkers/spb_burst_buf_bind.sv
dv/checkers/spb_inline_io_checker.sv
dv/checkers/spb_inline_io_bind.sv
dv/checkers/spb_inline_seq_order_checker.sv
dv/checkers/spb_inline_seq_order_bind.sv
dv/checkers/spb_out_packet_checker.sv
dv/checkers/spb_out_packet_bind.sv
