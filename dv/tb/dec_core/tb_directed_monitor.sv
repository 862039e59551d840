// =============================================================================
// tb_directed_monitor.sv : probes for the directed decoder core tests
// =============================================================================

// -----------------------------------------------------------------------------
// Check node array input
// -----------------------------------------------------------------------------
module tb_cn_input_probe
  import spb_pkg::*;
(
  input logic                          clk,
  input logic                          rst_n,
  input logic          [NUM_LANES-1:0] in_valid,
  input logic          [NUM_LANES-1:0] in_ready,
  input spb_edge_tag_t [NUM_LANES-1:0] in_tag
);
  import "DPI-C" function void spb_tb_probe_cn(input int valid, input int fire, input int frames);

  logic [NUM_LANES-1:0][FRAME_W-1:0] lane_frame;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) lane_frame[l] = in_tag[l].frame;
  end

  always @(posedge clk) begin
    if (rst_n) spb_tb_probe_cn(int'(in_valid), int'(in_valid) & int'(in_ready), int'(lane_frame));
  end
endmodule

bind spb_cn_array tb_cn_input_probe u_tb_cn_input_probe (
  .clk      (clk),
  .rst_n    (rst_n),
  .in_valid (in_valid),
  .in_ready (in_ready),
  .in_tag   (in_tag)
);

// -----------------------------------------------------------------------------
// Jobs, staging, C2V messages and decisions of the core
// -----------------------------------------------------------------------------
module tb_core_probe
  import spb_pkg::*;
(
  input logic                                    clk,
  input logic                                    rst_n,
  input logic                                    job_valid,
  input logic                                    job_ready,
  input logic                                    former_valid,
  input logic                                    former_ready,
  input logic          [FRAME_W-1:0]             former_frame,
  input logic                                    fdone_valid,
  input logic                                    fdone_ready,
  input logic          [FRAME_W-1:0]             fdone_frame,
  input logic          [NUM_LANES-1:0]           c2v_valid,
  input logic          [NUM_LANES-1:0]           c2v_ready,
  input spb_edge_tag_t [NUM_LANES-1:0]           c2v_tag,
  input logic          [NUM_LANES-1:0]           dec_valid,
  input logic          [NUM_LANES-1:0][SYM_W-1:0] dec_sym,
  input spb_edge_tag_t [NUM_LANES-1:0]           dec_tag
);
  import "DPI-C" function void spb_tb_probe_stage(input int kind, input int frame);
  import "DPI-C" function void spb_tb_probe_edge(input int kind, input int frame, input int iter, input int layer,
                                                 input int col, input int sym);

  localparam int STAGE_JOB   = 0;
  localparam int STAGE_START = 1;
  localparam int STAGE_DONE  = 2;
  localparam int EDGE_C2V    = 0;
  localparam int EDGE_DEC    = 1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (job_valid && job_ready) spb_tb_probe_stage(STAGE_JOB, 0);
      if (former_valid && former_ready) spb_tb_probe_stage(STAGE_START, int'(former_frame));
      if (fdone_valid && fdone_ready) spb_tb_probe_stage(STAGE_DONE, int'(fdone_frame));
      for (int l = 0; l < NUM_LANES; l++) begin
        if (c2v_valid[l] && c2v_ready[l])
          spb_tb_probe_edge(EDGE_C2V, int'(c2v_tag[l].frame), int'(c2v_tag[l].iter), int'(c2v_tag[l].layer),
                            int'(c2v_tag[l].col), 0);
        if (dec_valid[l])
          spb_tb_probe_edge(EDGE_DEC, int'(dec_tag[l].frame), int'(dec_tag[l].iter), int'(dec_tag[l].layer),
                            int'(dec_tag[l].col), int'(dec_sym[l]));
      end
    end
  end
endmodule

bind spb_dec_core tb_core_probe u_tb_core_probe (
  .clk          (clk),
  .rst_n        (rst_n),
  .job_valid    (job_valid),
  .job_ready    (job_ready),
  .former_valid (former_valid),
  .former_ready (former_ready),
  .former_frame (former_frame),
  .fdone_valid  (fdone_valid),
  .fdone_ready  (fdone_ready),
  .fdone_frame  (fdone_frame),
  .c2v_valid    (c2v_valid),
  .c2v_ready    (c2v_ready),
  .c2v_tag      (c2v_tag),
  .dec_valid    (dec_valid),
  .dec_sym      (dec_sym),
  .dec_tag      (dec_tag)
);

// -----------------------------------------------------------------------------
// Layer retirement and the stop of each slot
// -----------------------------------------------------------------------------
module tb_retire_probe
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
  input logic               start,
  input logic               retire_valid,
  input logic [SEQ_G_W-1:0] retire_seq,
  input logic               stop
);
  import "DPI-C" function void spb_tb_probe_retire(input int kind, input string where, input int seq);

  localparam int RETIRE_START = 0;
  localparam int RETIRE_LAYER = 1;
  localparam int RETIRE_STOP  = 2;

  logic stop_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stop_seen <= 1'b0;
    else        stop_seen <= stop && !start;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (start) spb_tb_probe_retire(RETIRE_START, $sformatf("%m"), 0);
      if (retire_valid) spb_tb_probe_retire(RETIRE_LAYER, $sformatf("%m"), int'(retire_seq));
      if (stop && !stop_seen) spb_tb_probe_retire(RETIRE_STOP, $sformatf("%m"), int'(retire_seq));
    end
  end
endmodule

bind spb_layer_retire tb_retire_probe u_tb_retire_probe (
  .clk          (clk),
  .rst_n        (rst_n),
  .start        (start),
  .retire_valid (retire_valid),
  .retire_seq   (retire_seq),
  .stop         (stop)
);

// -----------------------------------------------------------------------------
// Decoding slots held by a frame
// -----------------------------------------------------------------------------
module tb_slot_probe
  import spb_pkg::*;
(
  input logic                     clk,
  input logic                     rst_n,
  input logic [NUM_DEC_SLOTS-1:0] slot_busy
);
  import "DPI-C" function void spb_tb_probe_slots(input int busy);

  always @(posedge clk) begin
    if (rst_n) spb_tb_probe_slots(int'(slot_busy));
  end
endmodule

bind spb_frame_table tb_slot_probe u_tb_slot_probe (
  .clk      (clk),
  .rst_n    (rst_n),
  .slot_busy(slot_busy_q)
);

// -----------------------------------------------------------------------------
// Frame events that place aborts
// -----------------------------------------------------------------------------
module tb_frame_probe
  import spb_pkg::*;
(
  input logic                                    clk,
  input logic                                    rst_n,
  input logic                                    c2v_busy,
  input logic                                    c2v_drop,
  input logic          [FRAME_W-1:0]             c2v_frame,
  input logic          [MSG_PAGES-1:0]           free_map,
  input logic                                    grant,
  input logic          [FRAME_W-1:0]             grant_frame,
  input logic                                    mapped,
  input logic          [FRAME_W-1:0]             mapped_frame,
  input logic          [NUM_DEC_SLOTS-1:0]       slot_done,
  input logic          [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_frame,
  input logic          [NUM_DEC_SLOTS-1:0]       slot_done_old,
  input logic          [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_old_frame
);
  import "DPI-C" function void spb_tb_probe_frame(input int kind, input int frame);

  localparam int EVENT_C2V_WAIT   = 0;
  localparam int EVENT_SLOT_GRANT = 1;
  localparam int EVENT_MAPPED     = 2;
  localparam int EVENT_LEAVE      = 3;
  localparam int EVENT_GRANT_DUE  = 5;

  logic waiting;
  logic waiting_seen;

  assign waiting = c2v_busy && !c2v_drop && free_map == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) waiting_seen <= 1'b0;
    else        waiting_seen <= waiting;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (waiting && !waiting_seen) spb_tb_probe_frame(EVENT_C2V_WAIT, int'(c2v_frame));
      if (grant) spb_tb_probe_frame(EVENT_SLOT_GRANT, int'(grant_frame));
      if (mapped) spb_tb_probe_frame(EVENT_MAPPED, int'(mapped_frame));
      for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
        if (slot_done[s]) spb_tb_probe_frame(EVENT_LEAVE, int'(slot_frame[s]));
        if (slot_done_old[s]) spb_tb_probe_frame(EVENT_LEAVE, int'(slot_old_frame[s]));
      end
    end
  end

  // The grant of the coming edge, seen while the clock is low. It depends on
  // registered state only, so an abort can still be placed on that edge.
  always @(negedge clk) begin
    if (rst_n && grant) spb_tb_probe_frame(EVENT_GRANT_DUE, int'(grant_frame));
  end
endmodule

bind spb_frame_table tb_frame_probe u_tb_frame_probe (
  .clk           (clk),
  .rst_n         (rst_n),
  .c2v_busy      (c2v_busy),
  .c2v_drop      (c2v_drop),
  .c2v_frame     (c2v_frame),
  .free_map      (u_pages.free_map_q),
  .grant         (assign_fire && !aborted_q[ready_frame]),
  .grant_frame   (ready_frame),
  .mapped        (c2v_done_valid),
  .mapped_frame  (c2v_done_frame),
  .slot_done     (slot_done),
  .slot_frame    (slot_frame_q),
  .slot_done_old (slot_done_old),
  .slot_old_frame(slot_old_frame_q)
);
