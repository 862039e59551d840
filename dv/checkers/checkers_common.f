dv/checkers/spb_check_pkg.sv
dv/checkers/spb_regs_checker.sv
dv/checkers/spb_regs_bind.sv
dv/checkers/spb_profile_mgr_checker.sv
dv/checkers/spb_profile_mgr_bind.sv
dv/checkers/spb_profile_mgr_ref_checker.sv
dv/checkers/spb_profile_mgr_ref_bind.sv
dv/checkers/spb_profile_mgr_mon.sv
dv/checkers/spb_profile_mgr_mon_bind.sv
dv/checkers/spb_prof_validate_checker.sv
dv/checkers/spb_prof_validate_bind.sv
dv/checkers/spb_prof_scan_checker.sv
dv/checkers/spb_prof_scan_bind.sv
dv/checkers/spb_harq_ctl_checker.sv
dv/checkers/spb_harq_ctl_bind.sv
dv/checkers/spb_rate_rec_checker.sv
dv/checkers/spb_rate_rec_bind.sv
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
dv/checkers/spb_ecn_sorter_out_checker.sv
dv/checkers/spb_ecn_sorter_out_bind.sv
dv/checkers/spb_ecn_sorter_fill_checker.sv
dv/checkers/spb_ecn_sorter_fill_bind.sv
dv/checkers/spb_syndrome_checker.sv
dv/checkers/spb_syndrome_bind.sv
dv/checkers/spb_msg_mem_checker.sv
dv/checkers/spb_msg_mem_bind.sv
dv/checkers/spb_edge_fetch_checker.sv
dv/checkers/spb_edge_fetch_bind.sv
dv/checkers/spb_layer_sched_checker.sv
dv/checkers/spb_layer_sched_bind.sv
dv/checkers/spb_page_alloc_checker.sv
dv/checkers/spb_page_alloc_bind.sv
dv/checkers/spb_frame_table_checker.sv
dv/checkers/spb_frame_table_bind.sv
dv/checkers/spb_page_use_checker.sv
dv/checkers/spb_page_use_bind.sv
dv/checkers/spb_dec_buf_checker.sv
dv/checkers/spb_dec_buf_bind.sv
dv/checkers/spb_core_ram_fifo_checker.sv
dv/checkers/spb_core_ram_fifo_bind.sv
dv/checkers/spb_cn_array_monitor.sv
dv/checkers/spb_slot_monitor.sv
