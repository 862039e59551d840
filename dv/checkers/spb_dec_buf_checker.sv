// =============================================================================
// spb_dec_buf_checker.sv : assertions of the decision buffer
// =============================================================================

module spb_dec_buf_checker
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  input logic                                  former_rd,
  input logic [      FRAME_W-1:0]              former_frame,
  input logic                                  merge_valid_q,
  input logic [      FRAME_W-1:0]              merge_frame_q,
  input logic                                  merge_bypass_q,
  input logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_frame,
  input logic [NUM_DEC_SLOTS-1:0]              ret_rd_req,
  input logic [NUM_DEC_SLOTS-1:0][DBUF_AW-1:0] ret_rd_addr,
  input logic [NUM_DEC_SLOTS-1:0]              ret_wr_req,
  input logic [NUM_DEC_SLOTS-1:0][DBUF_AW-1:0] ret_wr_addr,
  input logic                                  out_req,
  input logic [      FRAME_W-1:0]              out_frame
);

  // ---------------------------------------------------------------------------
  // One user per frame RAM
  // ---------------------------------------------------------------------------
  // Every frame RAM is driven by one requester at a time, so the priority of
  // the port select never drops a request.
  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_frame
    localparam logic [FRAME_W-1:0] FRAME = FRAME_W'(f);

    logic [NUM_DEC_SLOTS+1:0] readers;
    logic [NUM_DEC_SLOTS:0]   writers;

    always_comb begin
      readers[NUM_DEC_SLOTS]   = former_rd && former_frame == FRAME;
      readers[NUM_DEC_SLOTS+1] = out_req && out_frame == FRAME;
      writers[NUM_DEC_SLOTS]   = merge_valid_q && merge_frame_q == FRAME;
      for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
        readers[s] = ret_rd_req[s] && slot_frame[s] == FRAME;
        writers[s] = ret_wr_req[s] && slot_frame[s] == FRAME;
      end
    end

    a_one_reader :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(readers));

    a_one_writer :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(writers));

    // The walk and the output never see the former's frame while it merges
    a_merge_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
      writers[NUM_DEC_SLOTS] |-> !readers[NUM_DEC_SLOTS+1] && (readers[NUM_DEC_SLOTS-1:0] == '0));
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_merge_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) merge_valid_q && merge_bypass_q);

  // The walk reads the word that it writes back in the same cycle
  logic [NUM_DEC_SLOTS-1:0] walk_same_word;

  always_comb begin
    for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
      walk_same_word[s] = ret_rd_req[s] && ret_wr_req[s] && ret_rd_addr[s] == ret_wr_addr[s];
    end
  end

  c_walk_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) |walk_same_word);

endmodule
