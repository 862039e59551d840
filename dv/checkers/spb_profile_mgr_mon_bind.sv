// =============================================================================
// spb_profile_mgr_mon_bind.sv : harness monitor binding of the profile manager
// =============================================================================

bind spb_profile_mgr spb_profile_mgr_mon u_profile_mgr_mon (
  .clk      (clk),
  .rst_n    (rst_n),
  .acc_valid(acc_valid),
  .acc_ready(acc_ready),
  .acc_slot (acc_slot),
  .acc_copy (acc_copy),
  .rel_valid(rel_valid),
  .rel_copy (rel_copy)
);
