// =============================================================================
// tb_monitor.sv : debug trace of the layer scheduler
// =============================================================================

module tb_issue_monitor
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  input logic                 layer_start,
  input logic [SEQ_G_W-1:0]   layer_seq,
  input logic [SEQ_G_W-1:0]   retired,
  input logic [HOLD_SLOTS-1:0] hold_written,
  input logic                 edge_valid,
  input logic                 edge_ready,
  input spb_fetch_edge_t      edge_in,
  input logic                 stop,
  input logic                 mid_q
);
  import "DPI-C" function void spb_tb_layer(input int kind, input string where, input int seq);
  bit debug;
  longint cycle;
  initial debug = $test$plusargs("trace");
  always @(posedge clk) begin
    cycle++;
    // Events before the first reset edge carry random initial values
    if (rst_n && layer_start) spb_tb_layer(0, $sformatf("%m"), int'(layer_seq));
    if (debug && layer_start) $display("[%0d] %m issue layer %0d (iter %0d layer %0d) retired %0d written %b mask %b",
                                       cycle, layer_seq, edge_in.iter, edge_in.layer, retired, hold_written, edge_in.mask);
    if (debug && cycle % 2000 == 0) $display("[%0d] %m edge_valid %0d ready %0d mid %0d stop %0d lane %0d pos %0d seq %0d retired %0d written %b mask %b",
                                       cycle, edge_valid, edge_ready, mid_q, stop, edge_in.lane, edge_in.pos, layer_seq, retired, hold_written, edge_in.mask);
  end
endmodule

module tb_retire_monitor
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic                                   clk,
  input logic                                   rst_n,
  input logic                                   retire_valid,
  input logic [SEQ_G_W-1:0]                     retire_seq,
  input logic [HOLD_SLOTS-1:0]                   busy_q,
  input logic [HOLD_SLOTS-1:0]                   closed_q,
  input logic [HOLD_SLOTS-1:0][LAYER_EDGE_W-1:0] edges_q,
  input logic [HOLD_SLOTS-1:0][LAYER_EDGE_W-1:0] dec_cnt_q,
  input logic [HOLD_SLOTS-1:0][ROWS_W-1:0]       rows_q,
  input logic [HOLD_SLOTS-1:0][ROWS_W-1:0]       row_cnt_q,
  input logic [HOLD_SLOTS-1:0][LAYER_EDGE_W-1:0] wr_cnt_q,
  input logic                                   old_done,
  input logic                                   stop_q,
  input logic [ROW_W-1:0]                       counter_q
);
  import "DPI-C" function void spb_tb_layer(input int kind, input string where, input int seq);
  bit debug;
  longint cycle;
  bit [HOLD_SLOTS-1:0] complete_q;
  initial debug = $test$plusargs("trace");
  always @(posedge clk) begin
    cycle++;
    if (rst_n && retire_valid) spb_tb_layer(2, $sformatf("%m"), int'(retire_seq));
    for (int h = 0; h < HOLD_SLOTS; h++) begin
      automatic bit c = busy_q[h] && closed_q[h] && dec_cnt_q[h] == edges_q[h] && row_cnt_q[h] == rows_q[h] && wr_cnt_q[h] == edges_q[h];
      if (rst_n && c && !complete_q[h]) spb_tb_layer(1, $sformatf("%m"), h);
      complete_q[h] = c;
    end
    if (debug && retire_valid) $display("[%0d] %m retire %0d counter %0d", cycle, retire_seq, counter_q);
    if (debug && cycle % 2000 == 0)
      for (int h = 0; h < HOLD_SLOTS; h++)
        $display("[%0d] %m hold %0d busy %0d closed %0d edges %0d dec %0d rows %0d/%0d wr %0d stop %0d old done %0d",
                 cycle, h, busy_q[h], closed_q[h], edges_q[h], dec_cnt_q[h], row_cnt_q[h], rows_q[h], wr_cnt_q[h], stop_q, old_done);
  end
endmodule

bind spb_layer_issue tb_issue_monitor u_tb_monitor (
  .clk          (clk),
  .rst_n        (rst_n),
  .layer_start  (layer_start),
  .layer_seq    (layer_seq),
  .retired      (retired),
  .hold_written (hold_written),
  .edge_valid   (edge_valid),
  .edge_ready   (edge_ready),
  .edge_in      (edge_in),
  .stop         (stop),
  .mid_q        (mid_q)
);

bind spb_layer_retire tb_retire_monitor u_tb_monitor (
  .clk          (clk),
  .rst_n        (rst_n),
  .retire_valid (retire_valid),
  .retire_seq   (retire_seq),
  .busy_q       (busy_q),
  .closed_q     (closed_q),
  .edges_q      (edges_q),
  .dec_cnt_q    (dec_cnt_q),
  .rows_q       (rows_q),
  .row_cnt_q    (row_cnt_q),
  .wr_cnt_q     (wr_cnt_q),
  .old_done     (old_done),
  .stop_q       (stop_q),
  .counter_q    (counter_q)
);

// Per-edge values of the decoder core, compared with the model trace in C++
module tb_core_monitor
  import spb_pkg::*;
(
  input logic                            clk,
  input logic                            rst_n,
  input logic                            former_valid,
  input logic                            former_ready,
  input logic [FRAME_W-1:0]              former_frame,
  input logic          [NUM_LANES-1:0]   c2v_valid,
  input logic          [NUM_LANES-1:0]   c2v_ready,
  input spb_msg_t      [NUM_LANES-1:0]   c2v_msg,
  input spb_edge_tag_t [NUM_LANES-1:0]   c2v_tag,
  input logic          [NUM_LANES-1:0]   dec_valid,
  input logic          [NUM_LANES-1:0][SYM_W-1:0] dec_sym,
  input spb_edge_tag_t [NUM_LANES-1:0]   dec_tag,
  input logic          [NUM_LANES-1:0]   vn_valid,
  input logic          [NUM_LANES-1:0]   vn_ready,
  input spb_msg_t      [NUM_LANES-1:0]   vn_channel,
  input spb_edge_tag_t [NUM_LANES-1:0]   vn_tag
);
  import "DPI-C" function void spb_tb_frame_start(input int frame);
  import "DPI-C" function void spb_tb_edge(input int kind, input int frame, input int iter, input int layer,
                                           input int edge_id, input int sym, input bit [MSG_W-1:0] msg);
  always @(posedge clk) begin
    if (rst_n) begin
      if (former_valid && former_ready) spb_tb_frame_start(int'(former_frame));
      for (int l = 0; l < NUM_LANES; l++) begin
        if (vn_valid[l] && vn_ready[l])
          spb_tb_edge(0, int'(vn_tag[l].frame), int'(vn_tag[l].iter), int'(vn_tag[l].layer),
                      int'(vn_tag[l].edge_id), 0, vn_channel[l]);
        if (c2v_valid[l] && c2v_ready[l])
          spb_tb_edge(1, int'(c2v_tag[l].frame), int'(c2v_tag[l].iter), int'(c2v_tag[l].layer),
                      int'(c2v_tag[l].edge_id), 0, c2v_msg[l]);
        if (dec_valid[l])
          spb_tb_edge(2, int'(dec_tag[l].frame), int'(dec_tag[l].iter), int'(dec_tag[l].layer),
                      int'(dec_tag[l].edge_id), int'(dec_sym[l]), '0);
      end
    end
  end
endmodule

bind spb_dec_core tb_core_monitor u_tb_core_monitor (
  .clk          (clk),
  .rst_n        (rst_n),
  .former_valid (former_valid),
  .former_ready (former_ready),
  .former_frame (former_frame),
  .c2v_valid    (c2v_valid),
  .c2v_ready    (c2v_ready),
  .c2v_msg      (c2v_msg),
  .c2v_tag      (c2v_tag),
  .dec_valid    (dec_valid),
  .dec_sym      (dec_sym),
  .dec_tag      (dec_tag),
  .vn_valid     (vn_valid),
  .vn_ready     (vn_ready),
  .vn_channel   (vn_channel),
  .vn_tag       (vn_tag)
);

// Operands seen by the decision engine
module tb_decision_monitor
  import spb_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  in_valid,
  input logic                  in_ready,
  input spb_msg_t              in_u,
  input logic [EDGE_TAG_W-1:0] in_tag
);
  import "DPI-C" function void spb_tb_edge(input int kind, input int frame, input int iter, input int layer,
                                           input int edge_id, input int sym, input bit [MSG_W-1:0] msg);
  spb_edge_tag_t tag;
  assign tag = spb_edge_tag_t'(in_tag);
  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready)
      spb_tb_edge(3, int'(tag.frame), int'(tag.iter), int'(tag.layer), int'(tag.edge_id), 0, in_u);
  end
endmodule

bind spb_decision tb_decision_monitor u_tb_decision_monitor (
  .clk      (clk),
  .rst_n    (rst_n),
  .in_valid (in_valid),
  .in_ready (in_ready),
  .in_u     (in_u),
  .in_tag   (in_tag)
);
