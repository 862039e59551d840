// =============================================================================
// spb_cn_array_standin.sv : model-backed check node array for the testbench
// =============================================================================

`ifdef SPB_TB_CN_STANDIN

// Collects each row of a lane, runs the reference forward-backward step on it
// through DPI, and returns the outputs in edge order after a fixed delay.
module spb_cn_array
  import spb_pkg::*;
(
  input  logic                            clk,
  input  logic                            rst_n,

  input  logic            [NUM_LANES-1:0] in_valid,
  output logic            [NUM_LANES-1:0] in_ready,
  input  spb_msg_t        [NUM_LANES-1:0] in_msg,
  input  spb_engine_cfg_t [NUM_LANES-1:0] in_cfg,
  input  spb_edge_tag_t   [NUM_LANES-1:0] in_tag,

  output logic            [NUM_LANES-1:0] out_valid,
  input  logic            [NUM_LANES-1:0] out_ready,
  output spb_msg_t        [NUM_LANES-1:0] out_msg,
  output spb_edge_tag_t   [NUM_LANES-1:0] out_tag
);

  import "DPI-C" function void spb_tb_cn_push(input int lane, input bit [MSG_W-1:0] msg);
  import "DPI-C" function void spb_tb_cn_row(input int lane, input int m, input int nm,
                                             input int budget, input int offset);
  import "DPI-C" function void spb_tb_cn_pop(input int lane, output bit [MSG_W-1:0] msg);

  localparam int DELAY = 60;

  longint        cycle;
  spb_msg_t      out_msg_q  [NUM_LANES][$];
  spb_edge_tag_t out_tag_q  [NUM_LANES][$];
  longint        out_time_q [NUM_LANES][$];
  spb_edge_tag_t row_tag_q  [NUM_LANES][$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign in_ready[l]  = (out_msg_q[l].size() < 64);
    assign out_valid[l] = rst_n && out_msg_q[l].size() != 0 && out_time_q[l][0] <= cycle;
    assign out_msg[l]   = (out_msg_q[l].size() != 0) ? out_msg_q[l][0] : '0;
    assign out_tag[l]   = (out_tag_q[l].size() != 0) ? out_tag_q[l][0] : '0;

    always_ff @(posedge clk) begin
      if (rst_n) begin
        if (out_valid[l] && out_ready[l]) begin
          void'(out_msg_q[l].pop_front());
          void'(out_tag_q[l].pop_front());
          void'(out_time_q[l].pop_front());
        end
        if (in_valid[l] && in_ready[l]) begin
          spb_tb_cn_push(l, in_msg[l]);
          row_tag_q[l].push_back(in_tag[l]);
          if (in_tag[l].pos_last) begin
            spb_tb_cn_row(l, in_cfg[l].gf256 ? 8 : 6, int'(in_cfg[l].nm), int'(in_cfg[l].budget),
                          int'(in_cfg[l].offset));
            while (row_tag_q[l].size() != 0) begin
              bit [MSG_W-1:0] msg;
              spb_tb_cn_pop(l, msg);
              out_msg_q[l].push_back(spb_msg_t'(msg));
              out_tag_q[l].push_back(row_tag_q[l].pop_front());
              out_time_q[l].push_back(cycle + DELAY);
            end
          end
        end
      end
    end
  end

endmodule

`endif
