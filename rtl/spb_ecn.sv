// =============================================================================
// spb_ecn.sv : elementary check node engine
// =============================================================================

// Steps go to the two sorter contexts in turn and leave in the same turn, so
// results come out in acceptance order.
module spb_ecn
  import spb_pkg::*;
#(
  parameter int TAG_BITS = 8
) (
  input  logic             clk,
  input  logic             rst_n,

  input  logic             in_valid,
  output logic             in_ready,
  input  spb_msg_t         in_a,
  input  spb_msg_t         in_b,
  input  spb_engine_cfg_t  in_cfg,
  input  logic [TAG_BITS-1:0] in_tag,

  output logic             out_valid,
  input  logic             out_ready,
  output spb_msg_t         out_msg,
  output logic [TAG_BITS-1:0] out_tag
);

  localparam int CONTEXTS = 2;

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------
  logic                stage_valid_q;
  spb_msg_t            stage_a_q;
  spb_msg_t            stage_b_q;
  logic [NM_W-1:0]     stage_nm_q;
  logic [BUDGET_W-1:0] stage_budget_q;
  logic [COST_W-1:0]   stage_offset_q;
  logic [TAG_BITS-1:0]    stage_tag_q;
  logic                turn_in_q;
  logic                turn_out_q;

  logic [CONTEXTS-1:0] load_valid;
  logic [CONTEXTS-1:0] load_ready;
  logic                stage_take;
  logic                in_take;

  assign stage_take = stage_valid_q && load_ready[turn_in_q];
  assign in_ready   = !stage_valid_q || stage_take;
  assign in_take    = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      turn_in_q     <= 1'b0;
    end else begin
      stage_valid_q <= in_take || (stage_valid_q && !stage_take);
      if (stage_take) begin
        turn_in_q <= !turn_in_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      stage_a_q      <= in_a;
      stage_b_q      <= in_b;
      stage_nm_q     <= in_cfg.nm;
      stage_budget_q <= in_cfg.budget;
      stage_offset_q <= in_cfg.offset;
      stage_tag_q    <= in_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Sorter contexts
  // ---------------------------------------------------------------------------
  logic     [CONTEXTS-1:0]            result_valid;
  logic     [CONTEXTS-1:0]            result_ready;
  spb_msg_t [CONTEXTS-1:0]            result_msg;
  logic     [CONTEXTS-1:0][TAG_BITS-1:0] result_tag;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context
    localparam logic TURN = 1'(c);

    assign load_valid[c]   = stage_valid_q && (turn_in_q == TURN);
    assign result_ready[c] = out_ready && (turn_out_q == TURN);

    spb_ecn_sorter #(
      .TAG_BITS (TAG_BITS)
    ) u_sorter (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_valid   (load_valid[c]),
      .load_ready   (load_ready[c]),
      .load_a       (stage_a_q),
      .load_b       (stage_b_q),
      .load_nm      (stage_nm_q),
      .load_budget  (stage_budget_q),
      .load_offset  (stage_offset_q),
      .load_tag     (stage_tag_q),
      .result_valid (result_valid[c]),
      .result_ready (result_ready[c]),
      .result_msg   (result_msg[c]),
      .result_tag   (result_tag[c])
    );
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
