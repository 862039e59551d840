rtl/spb_pkg.sv
rtl/spb_former_pkg.sv
rtl/spb_enc_pkg.sv
rtl/spb_core_pkg.sv
rtl/spb_cn_pkg.sv
rtl/spb_ram.sv
rtl/spb_ram_1r1w.sv
rtl/spb_rst_sync.sv
rtl/spb_regs.sv
rtl/spb_prof_etab.sv
rtl/spb_prof_scan.sv
rtl/spb_prof_validate.sv
rtl/spb_prof_ctl.sv
rtl/spb_profile_mgr.sv
rtl/spb_ctrl.sv
rtl/spb_dma_rd_chan.sv
rtl/spb_dma_wr_chan.sv
rtl/spb_dma.sv
rtl/spb_ring_cq.sv
rtl/spb_ring_fe.sv
rtl/spb_harq_ctl.sv
rtl/spb_rate_rec.sv
rtl/spb_offload_queue.sv
rtl/spb_offload_stream.sv
rtl/spb_offload_abort.sv
rtl/spb_offload_seq.sv
rtl/spb_offload_cpl.sv
rtl/spb_offload_io.sv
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
rtl/spb_enc_info.sv
rtl/spb_enc_final.sv
rtl/spb_enc_scan.sv
rtl/spb_enc_solve.sv
rtl/spb_enc_pack.sv
rtl/spb_enc_out.sv
rtl/spb_encoder.sv
rtl/spb_router_enc.sv
rtl/spb_job_router.sv
rtl/spb_offload.sv
