// =============================================================================
// spb_ring_fe_bind.sv : checker binding of the rings
// =============================================================================

bind spb_ring_cq spb_ring_cq_checker #(
  .QW     (QW),
  .ENTRY_W($bits(entry_t))
) u_ring_cq_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .acc_push    (acc_push),
  .acc_ring    (acc_ring),
  .cpl_valid   (cpl_valid),
  .cpl         (cpl),
  .pop         (pop),
  .pop_ring    (pop_ring),
  .head_q      (head_q),
  .fill_q      (fill_q),
  .count_q     (count_q),
  .filled_q    (filled_q),
  .entry_q     (entry_q),
  .record_seq  (record_q.seq),
  .rec_done    (rec_done),
  .rec_written (rec_written),
  .cq_stopped  (cq_stopped),
  .rec_ring    (rec_ring),
  .rec_start   (issue),
  .rec_pick    (pick),
  .cq_line     (cq_line),
  .cq_mask     (cq_mask),
  .cq_head     (cq_head),
  .cq_tail     (cq_tail),
  .cq_moved    (cq_moved),
  .rec_cmd_addr(rec_cmd_addr)
);
