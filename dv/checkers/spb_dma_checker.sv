// =============================================================================
// spb_dma_checker.sv : AXI4 manager assertions of the DMA
// =============================================================================

module spb_dma_checker
  import spb_pkg::*;
#(
  parameter int NW         = 3,
  parameter int MAX_READS  = 8,
  parameter int MAX_WRITES = 8,
  parameter int ROW        = 3,
  parameter int WOW        = 3
) (
  input logic              clk,
  input logic              rst_n,
  input logic [AXI_AW-1:0] axi_awaddr,
  input logic [       7:0] axi_awlen,
  input logic              axi_awvalid,
  input logic              axi_awready,
  input logic [AXI_DW-1:0] axi_wdata,
  input logic              axi_wlast,
  input logic              axi_wvalid,
  input logic              axi_wready,
  input logic              axi_bvalid,
  input logic              axi_bready,
  input logic [AXI_AW-1:0] axi_araddr,
  input logic [       7:0] axi_arlen,
  input logic              axi_arvalid,
  input logic              axi_arready,
  input logic              axi_rvalid,
  input logic              axi_rready,
  input logic [     ROW:0] rorder_count_q,
  input logic [     WOW:0] worder_count_q,
  input logic [     WOW:0] border_count_q,
  input logic [    NW-1:0] wreq_valid,
  input logic [    NW-1:0] wreq_ready,
  input logic              idle
);

  localparam int PAGE = 4096;

  // Checked from the second edge in reset, once the reset has been applied
  logic reset_held_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_held_q <= !rst_n;
  end

  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n && reset_held_q |-> !axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_rready && !axi_bready);

  // Read data and write responses are taken in every cycle out of reset,
  // including the first one
  a_resp_ready :
  assert property (@(posedge clk) rst_n |-> axi_rready && axi_bready);

  // ---------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      axi_araddr
  ) && $stable(
      axi_arlen
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      axi_awaddr
  ) && $stable(
      axi_awlen
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      axi_wdata
  ) && $stable(
      axi_wlast
  ));

  // ---------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> axi_araddr[3:0] == '0 && axi_arlen < 8'd16
                    && int'(axi_araddr[11:0]) + (int'(axi_arlen) + 1) * 16 <= PAGE);

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> axi_awaddr[3:0] == '0 && axi_awlen < 8'd16
                    && int'(axi_awaddr[11:0]) + (int'(axi_awlen) + 1) * 16 <= PAGE);

  // ---------------------------------------------------------------------------
  // Order queues
  // ---------------------------------------------------------------------------
  a_reads_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rorder_count_q) <= MAX_READS);

  a_writes_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(border_count_q) <= MAX_WRITES && worder_count_q <= border_count_q);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rvalid && axi_rready |-> rorder_count_q != '0);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) axi_bvalid && axi_bready |-> border_count_q != '0);

  // Idle lags by one cycle, in which no address could be accepted
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> rorder_count_q == '0 && border_count_q == '0 && worder_count_q == '0);

  // ---------------------------------------------------------------------------
  // Write address round robin
  // ---------------------------------------------------------------------------
  // After a grant the order starts at the next channel up and ends at the one
  // just granted. The reference rotates a doubled request vector.
  logic [NW-1:0]   aw_last_q;
  logic            aw_granted_q;
  logic [2*NW-1:0] aw_doubled;
  logic [NW-1:0]   aw_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_last_q    <= '0;
      aw_granted_q <= 1'b0;
    end else if (wreq_ready != '0) begin
      aw_last_q    <= wreq_ready;
      aw_granted_q <= 1'b1;
    end
  end

  always_comb begin
    aw_doubled  = {wreq_valid, wreq_valid};
    aw_expected = '0;
    for (int shift = 0; shift < NW; shift++) begin
      if (aw_last_q[shift]) begin
        aw_doubled = aw_doubled >> (shift + 1);
        for (int step = NW - 1; step >= 0; step--) begin
          if (aw_doubled[step]) begin
            aw_expected = NW'(1) << ((shift + 1 + step) % NW);
          end
        end
      end
    end
  end

  a_aw_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wreq_ready) && (wreq_ready & ~wreq_valid) == '0);

  a_aw_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) aw_granted_q && wreq_ready != '0 |-> wreq_ready == aw_expected);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_reads_max :
  cover property (@(posedge clk) disable iff (!rst_n) int'(rorder_count_q) == MAX_READS);

  c_writes_max :
  cover property (@(posedge clk) disable iff (!rst_n) int'(border_count_q) == MAX_WRITES);

  c_ar_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready);

  c_aw_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) axi_awvalid && !axi_awready);

  c_w_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready);

  c_idle :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(idle));

endmodule
