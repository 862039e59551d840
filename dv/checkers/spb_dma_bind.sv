// =============================================================================
// spb_dma_bind.sv : checker binding of the DMA
// =============================================================================

bind spb_dma spb_dma_checker #(
  .NW        (NW),
  .MAX_READS (MAX_READS),
  .MAX_WRITES(MAX_WRITES),
  .ROW       (ROW),
  .WOW       (WOW)
) u_dma_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .axi_awaddr    (axi_awaddr),
  .axi_awlen     (axi_awlen),
  .axi_awvalid   (axi_awvalid),
  .axi_awready   (axi_awready),
  .axi_wdata     (axi_wdata),
  .axi_wlast     (axi_wlast),
  .axi_wvalid    (axi_wvalid),
  .axi_wready    (axi_wready),
  .axi_bvalid    (axi_bvalid),
  .axi_bready    (axi_bready),
  .axi_araddr    (axi_araddr),
  .axi_arlen     (axi_arlen),
  .axi_arvalid   (axi_arvalid),
  .axi_arready   (axi_arready),
  .axi_rvalid    (axi_rvalid),
  .axi_rready    (axi_rready),
  .rorder_count_q(rorder_count_q),
  .worder_count_q(worder_count_q),
  .border_count_q(border_count_q),
  .wreq_valid    (wreq_valid),
  .wreq_ready    (wreq_ready),
  .idle          (idle)
);

bind spb_dma spb_dma_fifo_checker #(
  .DEPTH(2),
  .CW   (2)
) u_wstage_checker (
  .clk  (clk),
  .rst_n(rst_n),
  .push (fetch_pending_q),
  .pop  (w_fire),
  .count(wstage_count_q)
);

bind spb_dma_rd_chan spb_dma_fifo_checker #(
  .DEPTH(DEPTH),
  .CW   (QW + 1)
) u_rd_fifo_checker (
  .clk  (clk),
  .rst_n(rst_n),
  .push (beat_valid),
  .pop  (buf_fetch),
  .count(buf_count_q)
);

bind spb_dma_rd_chan spb_dma_fifo_checker #(
  .DEPTH(2),
  .CW   (2)
) u_rd_stage_checker (
  .clk  (clk),
  .rst_n(rst_n),
  .push (buf_pending_q),
  .pop  (head_pop),
  .count(stage_count_q)
);

bind spb_dma_wr_chan spb_dma_fifo_checker #(
  .DEPTH(DEPTH),
  .CW   (QW + 1)
) u_wr_fifo_checker (
  .clk  (clk),
  .rst_n(rst_n),
  .push (push),
  .pop  (fetch),
  .count(buf_count_q)
);
