// =============================================================================
// spb_fb_rows.sv : row records of the forward-backward unit
// =============================================================================

// Rows are kept in a ring of FB_ROWS records in arrival order. A record holds
// the row's degree, settings, schedule position, first store slot and the done
// marks of every message the engines have written back. Store slots are taken
// from a ring in arrival order, one per edge, so the edges of a row hold
// consecutive slots and rows give theirs back in the order they took them.
module spb_fb_rows
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input  logic                             in_take,
  input  logic                             in_last,
  input  spb_engine_cfg_t                  in_cfg,
  output logic            [FB_INDEX_W-1:0] in_index,
  output logic            [ FB_SLOT_W-1:0] in_slot,
  output logic                             in_row_room,

  input logic                pick,
  input logic [FB_ROW_W-1:0] pick_row,

  input logic        wb_take,
  input spb_fb_key_t wb_key,

  input logic retire,

  output logic            [ FB_ROWS-1:0]                              row_active_q,
  output logic            [ FB_ROWS-1:0]                              row_open_q,
  output logic            [ FB_ROWS-1:0][    DEG_W-1:0]               row_edges_q,
  output spb_engine_cfg_t [ FB_ROWS-1:0]                              row_cfg_q,
  output spb_fb_step_t    [ FB_ROWS-1:0]                              row_step_q,
  output logic            [ FB_ROWS-1:0][ FB_KINDS-1:0][FB_MARKS-1:0] row_done_q,
  output logic            [ FB_ROWS-1:0][FB_SLOT_W-1:0]               row_base_q,
  output logic            [FB_ROW_W-1:0]                              row_head_q
);

  localparam logic [FB_ROW_W:0] ROW_TOTAL = (FB_ROW_W + 1)'(FB_ROWS);
  localparam logic [DEG_W-1:0] DEG_ONE = DEG_W'(1);
  localparam logic [FB_STEP_W-1:0] STEP_ONE = FB_STEP_W'(1);
  localparam logic [FB_ROW_W-1:0] ROW_ONE = FB_ROW_W'(1);
  localparam logic [FB_SLOT_W:0] SLOT_TOTAL = (FB_SLOT_W + 1)'(FB_SLOTS);
  localparam logic [FB_SLOT_W-1:0] SLOT_ONE = FB_SLOT_W'(1);

  // Row and slot pointers wrap by overflow
  if ((FB_ROWS & (FB_ROWS - 1)) != 0 || (FB_SLOTS & (FB_SLOTS - 1)) != 0) begin : g_size_check
    $error("spb_fb_rows: FB_ROWS and FB_SLOTS must be powers of two");
  end

  logic [FB_ROWS-1:0][FB_STEP_W-1:0] row_ptr_q;
  logic [FB_ROW_W-1:0]               row_tail_q;
  logic [FB_ROW_W:0]                 row_count_q;
  logic                              open_valid_q;
  logic [FB_ROW_W-1:0]               open_row_q;
  logic                              in_new_row;
  logic [FB_ROW_W-1:0]               in_row;
  logic [FB_SLOT_W-1:0]              slot_tail_q;
  logic [FB_SLOT_W:0]                slot_count_q;
  logic [FB_SLOT_W:0]                slot_freed;

  // ---------------------------------------------------------------------------
  // Arrival
  // ---------------------------------------------------------------------------
  spb_fb_step_t in_first_step;

  assign in_new_row  = !open_valid_q;
  assign in_row      = in_new_row ? row_tail_q : open_row_q;
  assign in_index    = in_new_row ? '0 : row_edges_q[open_row_q];
  assign in_slot     = slot_tail_q;
  assign in_row_room = (!in_new_row || (row_count_q != ROW_TOTAL)) && (slot_count_q != SLOT_TOTAL);

  spb_fb_sched_rom u_first_step (
    .degree(in_index + DEG_ONE),
    .index ('0),
    .step  (in_first_step)
  );

  // ---------------------------------------------------------------------------
  // Schedule position
  // ---------------------------------------------------------------------------
  spb_fb_step_t [FB_ROWS-1:0] row_next_step;

  for (genvar r = 0; r < FB_ROWS; r++) begin : g_row_rom
    spb_fb_sched_rom u_next_step (
      .degree(row_edges_q[r]),
      .index (row_ptr_q[r] + STEP_ONE),
      .step  (row_next_step[r])
    );
  end

  // A row gives back its slots when it retires
  assign slot_freed = retire ? (FB_SLOT_W + 1)'(row_edges_q[row_head_q]) : '0;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_active_q <= '0;
      row_open_q   <= '0;
      row_edges_q  <= '0;
      row_cfg_q    <= '0;
      row_ptr_q    <= '0;
      row_step_q   <= '0;
      row_done_q   <= '0;
      row_base_q   <= '0;
      row_head_q   <= '0;
      row_tail_q   <= '0;
      row_count_q  <= '0;
      open_valid_q <= 1'b0;
      open_row_q   <= '0;
      slot_tail_q  <= '0;
      slot_count_q <= '0;
    end else begin
      // Arrival
      if (in_take) begin
        row_edges_q[in_row] <= in_index + DEG_ONE;
        row_open_q[in_row]  <= !in_last;
        open_valid_q        <= !in_last;
        open_row_q          <= in_row;
        slot_tail_q         <= slot_tail_q + SLOT_ONE;
        if (in_new_row) begin
          row_active_q[in_row] <= 1'b1;
          row_cfg_q[in_row]    <= in_cfg;
          row_done_q[in_row]   <= '0;
          row_base_q[in_row]   <= slot_tail_q;
          row_tail_q           <= row_tail_q + ROW_ONE;
        end
        if (in_last) begin
          row_step_q[in_row] <= in_first_step;
          row_ptr_q[in_row]  <= '0;
        end
      end

      // Issue
      if (pick) begin
        row_step_q[pick_row] <= row_next_step[pick_row];
        row_ptr_q[pick_row]  <= row_ptr_q[pick_row] + STEP_ONE;
      end

      // Write-back
      if (wb_take) begin
        row_done_q[wb_key.row][wb_key.id.kind][wb_key.id.index] <= 1'b1;
      end

      // Retirement
      if (retire) begin
        row_active_q[row_head_q] <= 1'b0;
        row_head_q               <= row_head_q + ROW_ONE;
      end

      row_count_q  <= row_count_q + (FB_ROW_W + 1)'(in_take && in_new_row) - (FB_ROW_W + 1)'(retire);
      slot_count_q <= slot_count_q + (FB_SLOT_W + 1)'(in_take) - slot_freed;
    end
  end

endmodule
