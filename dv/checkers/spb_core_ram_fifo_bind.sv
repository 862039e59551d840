// =============================================================================
// spb_core_ram_fifo_bind.sv : checker binding of the RAM FIFO
// =============================================================================

bind spb_core_ram_fifo spb_core_ram_fifo_checker #(
  .WIDTH (WIDTH),
  .DEPTH (DEPTH),
  .AW    (AW),
  .CW    (CW)
) u_core_ram_fifo_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .push_valid   (push_valid),
  .push_ready   (push_ready),
  .push_data    (push_data),
  .pop_valid    (pop_valid),
  .pop_ready    (pop_ready),
  .pop_data     (pop_data),
  .rd_req       (rd_req),
  .rd_ptr_q     (rd_ptr_q),
  .push         (push),
  .wr_ptr_q     (wr_ptr_q),
  .ram_count_q  (ram_count_q),
  .rd_pending_q (rd_pending_q),
  .out_count_q  (out_count_q)
);
