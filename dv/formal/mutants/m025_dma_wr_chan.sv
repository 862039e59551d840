// =============================================================================
// m025_dma_wr_chan.sv : DMA write channel miter for mutant M025
// =============================================================================

// The original and the mutant share every input and their first state, with
// the parameters of the DMA instance.
module m025_dma_wr_chan
  import spb_pkg::*;
#(
  parameter int DEPTH = 16,
  parameter int LEN_W = 16
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              cmd_valid,
  input  logic [AXI_AW-1:0] cmd_addr,
  input  logic [LEN_W-1:0]  cmd_len,
  input  logic              in_valid,
  input  logic [AXIS_DW-1:0] in_data,
  input  logic              req_ready,
  input  logic              push_ready,
  input  logic              fetch,
  input  logic              rsp_valid,
  input  logic              rsp_err,
  input  logic              rsp_last
);

  typedef struct packed {
    logic              cmd_ready;
    logic              in_ready;
    logic              req_valid;
    logic [AXI_AW-1:0] req_addr;
    logic [7:0]        req_len;
    logic              req_last;
    logic              push_valid;
    logic [3:0]        push_addr;
    logic [AXI_DW-1:0] push_data;
    logic [3:0]        fetch_addr;
    logic              done;
    logic              done_err;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  spb_dma_wr_chan #(
    .DEPTH (DEPTH),
    .LEN_W (LEN_W)
  ) u_gold (
    .clk       (clk),
    .rst_n     (rst_n),
    .cmd_valid (cmd_valid),
    .cmd_ready (gold.cmd_ready),
    .cmd_addr  (cmd_addr),
    .cmd_len   (cmd_len),
    .in_valid  (in_valid),
    .in_ready  (gold.in_ready),
    .in_data   (in_data),
    .req_valid (gold.req_valid),
    .req_ready (req_ready),
    .req_addr  (gold.req_addr),
    .req_len   (gold.req_len),
    .req_last  (gold.req_last),
    .push_valid (gold.push_valid),
    .push_ready (push_ready),
    .push_addr  (gold.push_addr),
    .push_data  (gold.push_data),
    .fetch      (fetch),
    .fetch_addr (gold.fetch_addr),
    .rsp_valid (rsp_valid),
    .rsp_err   (rsp_err),
    .rsp_last  (rsp_last),
    .done      (gold.done),
    .done_err  (gold.done_err)
  );

  spb_dma_wr_chan_mutant #(
    .DEPTH (DEPTH),
    .LEN_W (LEN_W)
  ) u_mut (
    .clk       (clk),
    .rst_n     (rst_n),
    .cmd_valid (cmd_valid),
    .cmd_ready (mutant.cmd_ready),
    .cmd_addr  (cmd_addr),
    .cmd_len   (cmd_len),
    .in_valid  (in_valid),
    .in_ready  (mutant.in_ready),
    .in_data   (in_data),
    .req_valid (mutant.req_valid),
    .req_ready (req_ready),
    .req_addr  (mutant.req_addr),
    .req_len   (mutant.req_len),
    .req_last  (mutant.req_last),
    .push_valid (mutant.push_valid),
    .push_ready (push_ready),
    .push_addr  (mutant.push_addr),
    .push_data  (mutant.push_data),
    .fetch      (fetch),
    .fetch_addr (mutant.fetch_addr),
    .rsp_valid (rsp_valid),
    .rsp_err   (rsp_err),
    .rsp_last  (rsp_last),
    .done      (mutant.done),
    .done_err  (mutant.done_err)
  );

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  `define SAME(name) (u_gold.name == u_mut.name)

  logic state_same;

  assign state_same = `SAME(in_active_q) && `SAME(aw_active_q) && `SAME(in_left_q) && `SAME(tail_q)
                   && `SAME(line_q) && `SAME(left_q) && `SAME(stage_q) && `SAME(stage_valid_q)
                   && `SAME(buf_wr_q) && `SAME(buf_rd_q) && `SAME(buf_count_q) && `SAME(half_q) && `SAME(low_q)
                   && `SAME(committed_q) && `SAME(err_q);

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
      assume (state_same);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs and lemmas
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (gold == mutant);
    assert (state_same);
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  // Bursts of exactly and just over the largest length
  localparam int BURST_BEATS = 16;

  always_comb begin
    cover (gold.req_valid && req_ready && u_gold.left_q == BURST_BEATS);
    cover (gold.req_valid && req_ready && u_gold.left_q == BURST_BEATS + 1);
  end

  `undef SAME

endmodule
