// =============================================================================
// spb_core_ram_fifo_bind.sv : checker binding of the RAM FIFO
// =============================================================================

bind spb_core_ram_fifo spb_core_ram_fifo_checker #(
  .WIDTH($bits(T)),
  .DEPTH(DEPTH),
  .PW   (PW),
  .CW   (CW)
) u_core_ram_fifo_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .push_valid    (push_valid),
  .push_ready    (push_ready),
  .push_data     (push_data),
  .pop_valid     (pop_valid),
  .pop_ready     (pop_ready),
  .pop_data      (pop_data),
  .count_q       (count_q),
  .ram_count_q   (ram_count_q),
  .ram_head_q    (ram_head_q),
  .ram_tail_q    (ram_tail_q),
  .ram_read      (ram_read),
  .push_ram      (push_ram),
  .read_pending_q(read_pending_q),
  .head_count    (head_count)
);
