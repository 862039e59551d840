dv/checkers/spb_check_pkg.sv
dv/checkers/spb_regs_checker.sv
dv/checkers/spb_regs_bind.sv
dv/checkers/spb_profile_mgr_checker.sv
dv/checkers/spb_profile_mgr_bind.sv
dv/checkers/spb_burst_buf_checker.sv
dv/checkers/spb_burst_buf_bind.sv
dv/checkers/spb_harq_ctl_checker.sv
dv/checkers/spb_harq_ctl_bind.sv
dv/checkers/spb_rate_rec_checker.sv
dv/checkers/spb_rate_rec_bind.sv
dv/checkers/spb_inline_io_checker.sv
dv/checkers/spb_inline_io_bind.sv
dv/checkers/spb_inline_seq_order_checker.sv
dv/checkers/spb_inline_seq_order_bind.sv
dv/checkers/spb_out_packet_checker.sv
dv/checkers/spb_out_packet_bind.sv
dv/checkers/spb_gf_tables_checker.sv
dv/checkers/spb_gf_tables_bind.sv
dv/checkers/spb_gf_perm_checker.sv
dv/checkers/spb_gf_perm_bind.sv
dv/checkers/spb_sym_former_checker.sv
dv/checkers/spb_former_lane_checker.sv
dv/checkers/spb_sym_former_bind.sv
dv/checkers/spb_vn_checker.sv
dv/checkers/spb_vn_engine_bind.sv
dv/checkers/spb_ecn_sorter_checker.sv
dv/checkers/spb_ecn_checker.sv
dv/checkers/spb_ecn_bind.sv
dv/checkers/spb_syndrome_checker.sv
dv/checkers/spb_syndrome_bind.sv
dv/checkers/spb_core_ram_fifo_checker.sv
dv/checkers/spb_core_ram_fifo_bind.sv
dv/checkers/spb_cn_array_monitor.sv
