// =============================================================================
// spb_harq_ctl_bind.sv : checker binding of the HARQ process locks
// =============================================================================

bind spb_harq_ctl spb_harq_ctl_checker u_harq_ctl_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .lock_grant  (lock_grant),
  .lock_proc   (lock_proc),
  .wb_begin    (wb_begin),
  .wb_proc     (wb_proc),
  .rel_valid   (rel_valid),
  .rel_proc    (rel_proc),
  .lock_req    (lock_req),
  .lock_slot   (lock_slot),
  .lock_gen    (lock_gen),
  .commit_valid(commit_valid),
  .commit_slot (commit_slot),
  .commit_gen  (commit_gen),
  .valid_q     (valid_q),
  .stale       (stale),
  .rel_ok      (rel_ok)
);
