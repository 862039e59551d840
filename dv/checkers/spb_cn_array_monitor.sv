// =============================================================================
// spb_cn_array_monitor.sv : check node array input monitor for the harness
// =============================================================================

module spb_cn_array_monitor
  import spb_pkg::*;
(
  input logic                            clk,
  input logic                            rst_n,
  input logic            [NUM_LANES-1:0] in_valid,
  input logic            [NUM_LANES-1:0] in_ready,
  input spb_engine_cfg_t [NUM_LANES-1:0] in_cfg,
  input spb_edge_tag_t   [NUM_LANES-1:0] in_tag
);
  import "DPI-C" function void spb_cn_array_sample(
    input int valid,
    input int fire,
    input int frames,
    input int first,
    input int cfg_low,
    input int cfg_high
  );

  logic [NUM_LANES-1:0]              lane_first;
  logic [NUM_LANES-1:0][FRAME_W-1:0] lane_frame;
  logic [NUM_LANES-1:0][7:0]         lane_cfg;

  // Per lane: frame, first layer of the first iteration, field and n_m
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_first[l] = in_tag[l].iter == '0 && in_tag[l].layer == '0;
      lane_frame[l] = in_tag[l].frame;
      lane_cfg[l]   = {in_cfg[l].gf256, 1'b0, in_cfg[l].nm};
    end
  end

  always @(posedge clk) begin
    if (rst_n)
      spb_cn_array_sample(int'(in_valid), int'(in_valid & in_ready), int'(lane_frame), int'(lane_first),
                          int'(lane_cfg[3:0]), int'(lane_cfg[7:4]));
  end
endmodule

bind spb_cn_array spb_cn_array_monitor u_cn_array_monitor (
  .clk     (clk),
  .rst_n   (rst_n),
  .in_valid(in_valid),
  .in_ready(in_ready),
  .in_cfg  (in_cfg),
  .in_tag  (in_tag)
);
