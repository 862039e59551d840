// =============================================================================
// spb_vn_merge.sv : VN unit results in edge order
// =============================================================================

module spb_vn_merge
  import spb_pkg::*;
#(
  parameter int ENGINES = VN_PER_LANE
) (
  input logic clk,
  input logic rst_n,

  // Edge order and weight-1 bypass
  input  logic                                    order_push,
  output logic                                    order_push_ready,
  input  logic          [$clog2(ENGINES + 1)-1:0] order_push_source,
  input  spb_msg_t                                bypass_msg,
  input  spb_edge_tag_t                           bypass_tag,
  output logic                                    bypass_free,

  // Engine results
  input  logic          [ENGINES-1:0] engine_out_valid,
  input  logic          [ENGINES-1:0] engine_out_final,
  input  spb_msg_t      [ENGINES-1:0] engine_out_msg,
  input  spb_edge_tag_t [ENGINES-1:0] engine_out_tag,
  output logic          [ENGINES-1:0] merge_take,

  output logic          out_valid,
  input  logic          out_ready,
  output spb_msg_t      out_msg,
  output spb_edge_tag_t out_tag,

  output logic order_pop,
  output logic order_head_valid
);

  localparam int SOURCE_W = $clog2(ENGINES + 1);
  localparam int ORDER_DEPTH = 16;
  localparam int ORDER_AW = $clog2(ORDER_DEPTH);

  localparam logic [SOURCE_W-1:0] SOURCE_BYPASS = SOURCE_W'(ENGINES);
  localparam logic [ORDER_AW:0] ORDER_FULL = (ORDER_AW + 1)'(ORDER_DEPTH);

  // ---------------------------------------------------------------------------
  // Bypass for columns of weight 1
  // ---------------------------------------------------------------------------
  logic          bypass_valid_q;
  spb_msg_t      bypass_msg_q;
  spb_edge_tag_t bypass_tag_q;
  logic          bypass_load;
  logic          bypass_take;

  assign bypass_load = order_push && order_push_source == SOURCE_BYPASS;
  assign bypass_free = !bypass_valid_q || bypass_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_valid_q <= 1'b0;
    end else if (bypass_load) begin
      bypass_valid_q <= 1'b1;
    end else if (bypass_take) begin
      bypass_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (bypass_load) begin
      bypass_msg_q <= bypass_msg;
      bypass_tag_q <= bypass_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Edge order
  // ---------------------------------------------------------------------------
  logic [SOURCE_W-1:0] order_source_q [ORDER_DEPTH];
  logic [ORDER_AW-1:0] order_head_q;
  logic [ORDER_AW-1:0] order_tail_q;
  logic [ORDER_AW:0]   order_count_q;
  logic [SOURCE_W-1:0] order_head_source;

  assign order_push_ready  = order_count_q != ORDER_FULL;
  assign order_head_valid  = order_count_q != '0;
  assign order_head_source = order_source_q[order_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (order_push) begin
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (order_pop) begin
        order_head_q <= order_head_q + 1'b1;
      end
      order_count_q <= order_count_q + (ORDER_AW + 1)'(order_push) - (ORDER_AW + 1)'(order_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (order_push) begin
      order_source_q[order_tail_q] <= order_push_source;
    end
  end

  // ---------------------------------------------------------------------------
  // Output merge
  // ---------------------------------------------------------------------------
  logic          merge_valid;
  spb_msg_t      merge_msg;
  spb_edge_tag_t merge_tag;
  logic          merge_load;

  always_comb begin
    merge_valid = order_head_valid && (order_head_source == SOURCE_BYPASS) && bypass_valid_q;
    merge_msg   = bypass_msg_q;
    merge_tag   = bypass_tag_q;
    for (int s = 0; s < ENGINES; s++) begin
      if (int'(order_head_source) == s) begin
        merge_valid = order_head_valid && engine_out_valid[s] && engine_out_final[s];
        merge_msg   = engine_out_msg[s];
        merge_tag   = engine_out_tag[s];
      end
    end
  end

  assign merge_load  = merge_valid && (!out_valid || out_ready);
  assign order_pop   = merge_load;
  assign bypass_take = merge_load && (order_head_source == SOURCE_BYPASS);

  always_comb begin
    for (int s = 0; s < ENGINES; s++) begin
      merge_take[s] = merge_load && (int'(order_head_source) == s);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (!out_valid || out_ready) begin
      out_valid <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_load) begin
      out_msg <= merge_msg;
      out_tag <= merge_tag;
    end
  end

endmodule
