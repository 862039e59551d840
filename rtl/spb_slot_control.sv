// =============================================================================
// spb_slot_control.sv : decoding slot state and lane result matching
// =============================================================================

// Once every layer of the frame has been issued, or the frame has stopped and
// its staged layer has been issued, the slot is sealed and opened to the next
// frame, which is issued while the sealed frame drains. A frame only stops
// while no sealed frame drains, so a stopped frame is always sealed.
module spb_slot_control
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Slot index, tied in the parent
  input logic [SLOT_IDX_W-1:0] slot_index,

  // Frame records
  input  spb_frame_info_t [NUM_FRAMES-1:0] frame_info,
  input  logic            [   FRAME_W-1:0] slot_frame,
  output spb_frame_info_t                  info,
  output logic            [      NM_W-1:0] slot_nm,

  // Slot state
  input  logic slot_start,
  output logic start_new,
  output logic renew,
  output logic seal,
  output logic slot_open,
  output logic slot_done,
  output logic slot_done_old,
  output logic fetch_flush,
  input  logic fetch_idle,
  input  logic fetch_drained,
  input  logic issue_busy,
  input  logic stop,
  input  logic old_done,
  input  logic draining,

  // Layer release
  input  logic issue_want,
  input  logic slot_mapped,
  output logic release_want,

  // Frame of the decision buffer walk
  input  logic               slot_old_busy,
  input  logic [FRAME_W-1:0] slot_old_frame,
  output logic [FRAME_W-1:0] retire_frame,

  // Lane offers of the slot
  input  logic [NUM_LANES-1:0] lane_valid,
  output logic                 slot_lane_valid,

  // Lane results of the slot
  input  logic [NUM_LANES-1:0]                 dec_valid,
  input  logic [NUM_LANES-1:0]                 dec_found,
  input  logic [NUM_LANES-1:0][SLOT_IDX_W-1:0] dec_slot,
  output logic [NUM_LANES-1:0]                 dec_mine,
  input  logic [NUM_LANES-1:0]                 row_valid,
  input  logic [NUM_LANES-1:0]                 row_found,
  input  logic [NUM_LANES-1:0][SLOT_IDX_W-1:0] row_slot,
  output logic [NUM_LANES-1:0]                 row_mine,
  input  logic [NUM_LANES-1:0]                 wr_done,
  input  logic [NUM_LANES-1:0]                 wr_last,
  input  logic [NUM_LANES-1:0][SLOT_IDX_W-1:0] wr_slot,
  output logic [NUM_LANES-1:0]                 wr_mine
);

  typedef enum logic [1:0] {
    SL_IDLE = 2'd0,
    SL_RUN  = 2'd1,
    SL_OPEN = 2'd2
  } slot_state_e;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  slot_state_e state_q;

  assign info        = frame_info[slot_frame];
  assign slot_nm     = info.cfg.nm;
  assign seal        = (state_q == SL_RUN) && !issue_busy && !draining && (stop || fetch_drained);
  assign renew       = (state_q == SL_OPEN) && slot_start;
  assign start_new   = slot_start && !renew;
  assign fetch_flush = seal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SL_IDLE;
    end else begin
      case (state_q)
        SL_IDLE: begin
          if (slot_start) begin
            state_q <= SL_RUN;
          end
        end
        SL_RUN: begin
          if (seal) begin
            state_q <= SL_OPEN;
          end
        end
        SL_OPEN: begin
          if (slot_start) begin
            state_q <= SL_RUN;
          end else if (old_done) begin
            state_q <= SL_IDLE;
          end
        end
        default: begin
          state_q <= SL_IDLE;
        end
      endcase
    end
  end

  assign slot_open     = (state_q == SL_OPEN) && fetch_idle;
  assign slot_done     = (state_q == SL_OPEN) && old_done && !slot_start;
  assign slot_done_old = old_done && ((state_q != SL_OPEN) || slot_start);

  // No layer of a frame issues before its C2V group is mapped
  assign release_want = issue_want && slot_mapped;

  // The decision buffer follows the frame that the walk retires
  assign retire_frame = slot_old_busy ? slot_old_frame : slot_frame;

  assign slot_lane_valid = |lane_valid;

  // ---------------------------------------------------------------------------
  // Lane results
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      dec_mine[l] = dec_valid[l] && dec_found[l] && dec_slot[l] == slot_index;
      row_mine[l] = row_valid[l] && row_found[l] && row_slot[l] == slot_index;
      wr_mine[l]  = wr_done[l] && wr_last[l] && wr_slot[l] == slot_index;
    end
  end

endmodule
