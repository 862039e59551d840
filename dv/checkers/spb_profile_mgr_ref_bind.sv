// =============================================================================
// spb_profile_mgr_ref_bind.sv : reference-count checker binding
// =============================================================================

bind spb_profile_mgr spb_profile_mgr_ref_checker u_profile_mgr_ref_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .acc_valid    (acc_valid),
  .acc_ready    (acc_ready),
  .acc_copy     (acc_copy),
  .rel_valid    (rel_valid),
  .rel_copy     (rel_copy),
  .copy_count_q (u_ctl.copy_count_q),
  .copy_state_q (u_ctl.copy_state_q),
  .slot_active_q(u_ctl.slot_active_q),
  .cmd_commit   (u_ctl.cmd_commit),
  .cmd_validate (cmd_validate),
  .header_write (u_ctl.header_write),
  .reg_shadow   (u_ctl.reg_shadow),
  .val_active_q (val_active_q),
  .val_copy_q   (val_copy_q),
  .val_ram_req  (val_ram_req),
  .val_ram_we   (val_ram_we),
  .edge_busy    (edge_busy),
  .edge_slot_q  (u_ctl.edge_slot_q),
  .edge_copy_q  (edge_copy),
  .edge_dirty   (edge_dirty)
);
