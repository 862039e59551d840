rtl/spb_pkg.sv
rtl/spb_core_pkg.sv
rtl/spb_former_pkg.sv
rtl/spb_cn_pkg.sv
rtl/spb_ram_1r1w.sv
rtl/spb_ram.sv
rtl/spb_ram_1r1w.sv
rtl/spb_core_fifo.sv
rtl/spb_core_ram_fifo.sv
rtl/spb_decision_queue.sv
rtl/spb_core_fork.sv
rtl/spb_lane_links.sv
rtl/spb_gf_mul.sv
rtl/spb_gf_tables.sv
rtl/spb_gf_perm.sv
rtl/spb_former_front.sv
rtl/spb_former_gearbox.sv
rtl/spb_former_half_sort.sv
rtl/spb_former_lane.sv
rtl/spb_former_collect.sv
rtl/spb_sym_former.sv
rtl/spb_vn_engine.sv
rtl/spb_vn_chain.sv
rtl/spb_vn_merge.sv
rtl/spb_vn_unit.sv
rtl/spb_ecn_sorter.sv
rtl/spb_ecn_turn.sv
rtl/spb_ecn.sv
rtl/spb_fb_sched_rom.sv
rtl/spb_fb_rows.sv
rtl/spb_fb_pick.sv
rtl/spb_fb_store.sv
rtl/spb_fb_writeback.sv
rtl/spb_fb_out.sv
rtl/spb_fb_unit.sv
rtl/spb_cn_array.sv
rtl/spb_decision.sv
rtl/spb_syndrome.sv
rtl/spb_msg_mem.sv
rtl/spb_page_return.sv
rtl/spb_page_alloc.sv
rtl/spb_frame_table.sv
rtl/spb_edge_fetch.sv
rtl/spb_layer_issue.sv
rtl/spb_layer_retire.sv
rtl/spb_dec_hold.sv
rtl/spb_slot_control.sv
rtl/spb_layer_admit.sv
rtl/spb_c2v_write.sv
rtl/spb_former_write.sv
rtl/spb_operand_gather.sv
rtl/spb_dec_buf.sv
rtl/spb_output.sv
rtl/spb_layer_sched.sv
rtl/spb_dec_core.sv
dv/tb/dec_core/tb_dec_core.sv
dv/tb/dec_core/tb_monitor.sv
dv/tb/dec_core/tb_directed_monitor.sv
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
dv/checkers/spb_msg_mem_checker.sv
dv/checkers/spb_msg_mem_bind.sv
dv/checkers/spb_edge_fetch_checker.sv
dv/checkers/spb_edge_fetch_bind.sv
dv/checkers/spb_core_ram_fifo_checker.sv
dv/checkers/spb_core_ram_fifo_bind.sv
