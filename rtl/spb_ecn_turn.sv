// =============================================================================
// spb_ecn_turn.sv : input and output turns of the check engine
// =============================================================================

module spb_ecn_turn
  import spb_pkg::*;
  import spb_cn_pkg::*;
#(
  parameter int TAG_BITS = FB_KEY_W
) (
  input logic clk,
  input logic rst_n,

  // Steps in
  input  logic in_valid,
  output logic in_ready,
  output logic in_ready_ahead,

  // Sorter loads
  output logic [ECN_CONTEXTS-1:0] load_valid,
  input  logic [ECN_CONTEXTS-1:0] load_ready,
  input  logic [ECN_CONTEXTS-1:0] load_ready_ahead,

  // Sorter results
  input  logic     [ECN_CONTEXTS-1:0]               result_valid,
  output logic     [ECN_CONTEXTS-1:0]               result_ready,
  input  spb_msg_t [ECN_CONTEXTS-1:0]               result_msg,
  input  logic     [ECN_CONTEXTS-1:0][TAG_BITS-1:0] result_tag,

  // Results out
  output logic                    out_valid,
  input  logic                    out_ready,
  output spb_msg_t                out_msg,
  output logic     [TAG_BITS-1:0] out_tag
);

  // ---------------------------------------------------------------------------
  // Input turn
  // ---------------------------------------------------------------------------
  // in_ready_ahead: a step presented ECN_LOAD_AHEAD cycles later is taken at
  // once, provided no other step is taken in between.
  logic turn_in_q;
  logic turn_out_q;
  logic in_take;

  assign in_ready       = load_ready[turn_in_q];
  assign in_ready_ahead = load_ready_ahead[turn_in_q];
  assign in_take        = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_in_q <= 1'b0;
    end else begin
      if (in_take) begin
        turn_in_q <= !turn_in_q;
      end
    end
  end

  for (genvar c = 0; c < ECN_CONTEXTS; c++) begin : g_context
    localparam logic TURN = 1'(c);

    assign load_valid[c]   = in_valid && (turn_in_q == TURN);
    assign result_ready[c] = out_ready && (turn_out_q == TURN);
  end

  // ---------------------------------------------------------------------------
  // Output in turn
  // ---------------------------------------------------------------------------
  assign out_valid = result_valid[turn_out_q];
  assign out_msg   = result_msg[turn_out_q];
  assign out_tag   = result_tag[turn_out_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_out_q <= 1'b0;
    end else if (out_valid && out_ready) begin
      turn_out_q <= !turn_out_q;
    end
  end

endmodule
