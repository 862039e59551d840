// =============================================================================
// spb_fb_writeback.sv : FB unit input take, engine results and store addresses
// =============================================================================

module spb_fb_writeback
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Row input
  input  logic            in_valid,
  output logic            in_ready,
  output logic            in_take,
  input  logic [NM_W-1:0] in_nm,
  output logic            in_wide,
  input  logic            in_row_room,
  input  logic            in_tag_room,
  input  logic            in_busy,

  // Row records
  input logic            [ FB_ROWS-1:0][    DEG_W-1:0] row_edges_q,
  input spb_engine_cfg_t [ FB_ROWS-1:0]                row_cfg_q,
  input logic            [ FB_ROWS-1:0][FB_SLOT_W-1:0] row_base_q,
  input logic            [FB_ROW_W-1:0]                row_head_q,

  // Engines
  input  logic        [FB_ENGINE_W-1:0] op_engine_q,
  input  logic                          op_valid_q,
  output logic        [ FB_ENGINES-1:0] engine_in_valid,
  input  logic        [ FB_ENGINES-1:0] engine_out_valid,
  output logic        [ FB_ENGINES-1:0] engine_out_ready,
  input  spb_msg_t    [ FB_ENGINES-1:0] engine_out_msg,
  input  spb_fb_key_t [ FB_ENGINES-1:0] engine_out_key,

  // Write-back
  output logic                          result_take,
  output spb_fb_key_t                   result_key,
  output logic                          wb_valid_q,
  output logic                          wb_high_q,
  output logic                          wb_wide_q,
  output logic         [  FB_ROW_W-1:0] wb_row_q,
  output spb_fb_kind_e                  wb_bank_q,
  output logic         [FB_INDEX_W-1:0] wb_index_q,
  output logic         [ FB_SLOT_W-1:0] wb_slot_q,
  output spb_msg_t                      wb_msg_q,

  // Output read of the head row
  input  logic [FB_INDEX_W-1:0] out_index,
  output logic [ FB_SLOT_W-1:0] out_slot,
  output logic                  head_wide
);

  localparam logic [DEG_W-1:0] DEG_ONE = DEG_W'(1);
  localparam logic [DEG_W-1:0] DEG_TWO = DEG_W'(2);
  localparam logic [FB_INDEX_W-1:0] INDEX_ONE = FB_INDEX_W'(1);
  localparam logic [NM_W-1:0] NM_NARROW = NM_W'(FB_NM_NARROW);

  // ---------------------------------------------------------------------------
  // Row input
  // ---------------------------------------------------------------------------
  assign in_ready = in_row_room && in_tag_room && !in_busy;
  assign in_take  = in_valid && in_ready;
  assign in_wide  = in_nm > NM_NARROW;

  // ---------------------------------------------------------------------------
  // Engine select
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < FB_ENGINES; e++) begin : g_engine
    localparam logic [FB_ENGINE_W-1:0] ENGINE = FB_ENGINE_W'(e);

    assign engine_in_valid[e] = op_valid_q && (op_engine_q == ENGINE);
  end

  // ---------------------------------------------------------------------------
  // Write-back
  // ---------------------------------------------------------------------------
  // One result a cycle, lowest engine first. F_(dc-2) and B_1 go to the V
  // bank as V_(dc-1) and V_0, because only the output reads them. The result
  // is registered before it is written, because the engine outputs fan out to
  // every tile of three banks. Its done mark is set a cycle before the write,
  // which an operand read, made a cycle after the pick, never meets. The
  // output stage holds back a read of the word being written. Above n_m = 16
  // a V result writes its high word in the next cycle, and no result is taken
  // in between.
  logic [FB_ENGINES-1:0]   result_grant;
  spb_msg_t                result_msg;
  logic                    result_hold;
  logic [DEG_W-1:0]        result_degree;
  spb_fb_kind_e            result_bank;
  logic [FB_INDEX_W-1:0]   result_index;

  always_comb begin
    result_grant = engine_out_valid & (~engine_out_valid + FB_ENGINES'(1'b1));
    result_key   = '0;
    result_msg   = '0;
    for (int e = 0; e < FB_ENGINES; e++) begin
      result_key = result_key | (result_grant[e] ? engine_out_key[e] : spb_fb_key_t'('0));
      result_msg = result_msg | (result_grant[e] ? engine_out_msg[e] : spb_msg_t'('0));
    end
  end

  assign result_hold      = wb_valid_q && wb_wide_q && !wb_high_q && (wb_bank_q == FB_V);
  assign engine_out_ready = result_hold ? '0 : result_grant;
  assign result_take      = (engine_out_valid != '0) && !result_hold;
  assign result_degree    = row_edges_q[result_key.row];

  always_comb begin
    result_bank  = result_key.id.kind;
    result_index = result_key.id.index;
    if ((result_key.id.kind == FB_F) && (result_key.id.index == result_degree - DEG_TWO)) begin
      result_bank  = FB_V;
      result_index = result_degree - DEG_ONE;
    end else if ((result_key.id.kind == FB_B) && (result_key.id.index == INDEX_ONE)) begin
      result_bank  = FB_V;
      result_index = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
      wb_high_q  <= 1'b0;
    end else begin
      wb_valid_q <= result_take || result_hold;
      wb_high_q  <= result_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (result_take) begin
      wb_row_q   <= result_key.row;
      wb_bank_q  <= result_bank;
      wb_index_q <= result_index;
      wb_slot_q  <= row_base_q[result_key.row] + FB_SLOT_W'(result_index);
      wb_wide_q  <= row_cfg_q[result_key.row].nm > NM_NARROW;
      wb_msg_q   <= result_msg;
    end
  end

  // ---------------------------------------------------------------------------
  // Store addresses of the head row
  // ---------------------------------------------------------------------------
  assign out_slot  = row_base_q[row_head_q] + FB_SLOT_W'(out_index);
  assign head_wide = row_cfg_q[row_head_q].nm > NM_NARROW;

endmodule
