// =============================================================================
// spb_vn_chain.sv : step chain of one VN engine
// =============================================================================

module spb_vn_chain
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // New edge from the dispatch
  input logic                                      edge_valid,
  input spb_msg_t                                  edge_channel,
  input spb_msg_t        [        COL_DEG_MAX-2:0] edge_sibling,
  input logic            [$clog2(COL_DEG_MAX)-1:0] edge_count,
  input spb_engine_cfg_t                           edge_cfg,
  input spb_edge_tag_t                             edge_tag,

  // Engine input
  output logic            engine_in_valid,
  input  logic            engine_in_ready,
  output spb_msg_t        engine_in_a,
  output spb_msg_t        engine_in_b,
  output spb_engine_cfg_t engine_in_cfg,
  output logic            engine_in_final,
  output spb_edge_tag_t   engine_in_tag,

  // Engine output
  input  logic     engine_out_valid,
  output logic     engine_out_ready,
  input  spb_msg_t engine_out_msg,
  input  logic     engine_out_final,
  input  logic     merge_take,

  output logic chain_busy
);

  localparam int SIBLINGS = COL_DEG_MAX - 1;
  localparam int COUNT_W = $clog2(COL_DEG_MAX);

  localparam logic [COUNT_W-1:0] COUNT_ONE = COUNT_W'(1);

  // The chain holds at least one sibling beyond the first
  if (COL_DEG_MAX < 3) begin : g_col_deg_check
    $error("spb_vn_chain: COL_DEG_MAX %0d, at least 3 expected", COL_DEG_MAX);
  end

  // ---------------------------------------------------------------------------
  // Engine input
  // ---------------------------------------------------------------------------
  // An edge with more than one sibling stays on its engine. Each intermediate
  // result goes straight back into the engine with the next sibling, so the
  // engine takes no other edge until the last step of the chain is accepted.
  logic                                 chain_busy_q;
  logic [COUNT_W-1:0]                   chain_left_q;
  spb_msg_t [SIBLINGS-2:0]              chain_sibling_q;
  spb_engine_cfg_t                      chain_cfg_q;
  spb_edge_tag_t                        chain_tag_q;
  logic                                 chain_step;
  logic                                 engine_accept;

  always_comb begin
    if (chain_busy_q) begin
      engine_in_valid = engine_out_valid && !engine_out_final;
      engine_in_a     = engine_out_msg;
      engine_in_b     = chain_sibling_q[0];
      engine_in_cfg   = chain_cfg_q;
      engine_in_final = chain_left_q == COUNT_ONE;
      engine_in_tag   = chain_tag_q;
    end else begin
      engine_in_valid = edge_valid;
      engine_in_a     = edge_channel;
      engine_in_b     = edge_sibling[0];
      engine_in_cfg   = edge_cfg;
      engine_in_final = edge_count == COUNT_ONE;
      engine_in_tag   = edge_tag;
    end
  end

  assign engine_accept    = engine_in_valid && engine_in_ready;
  assign chain_step       = chain_busy_q && engine_accept;
  assign engine_out_ready = engine_out_final ? merge_take : chain_step;
  assign chain_busy       = chain_busy_q;

  // ---------------------------------------------------------------------------
  // Chain state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_busy_q <= 1'b0;
      chain_left_q <= '0;
    end else if (engine_accept) begin
      chain_busy_q <= !engine_in_final;
      chain_left_q <= chain_busy_q ? chain_left_q - COUNT_ONE : edge_count - COUNT_ONE;
    end
  end

  // Each chain step moves the siblings left down by one. The last entry is
  // left as it is, because no step reads it after the shift.
  always_ff @(posedge clk) begin
    if (engine_accept) begin
      if (chain_busy_q) begin
        for (int i = 0; i < SIBLINGS - 2; i++) begin
          chain_sibling_q[i] <= chain_sibling_q[i+1];
        end
      end else begin
        chain_sibling_q <= edge_sibling[SIBLINGS-1:1];
        chain_cfg_q     <= edge_cfg;
        chain_tag_q     <= edge_tag;
      end
    end
  end

endmodule
