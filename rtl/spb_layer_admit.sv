// =============================================================================
// spb_layer_admit.sv : release of staged layers to the lanes
// =============================================================================

module spb_layer_admit
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Slot state
  input logic [NUM_DEC_SLOTS-1:0][NM_W-1:0] slot_nm,
  input logic [NUM_DEC_SLOTS-1:0]           release_want,
  input logic [NUM_DEC_SLOTS-1:0]           slot_flowing,
  input logic [NUM_DEC_SLOTS-1:0]           slot_lane_valid,

  // Grant, at most one slot per cycle
  output logic [NUM_DEC_SLOTS-1:0] release_grant
);

  // ---------------------------------------------------------------------------
  // Lane quiet and gap
  // ---------------------------------------------------------------------------
  // The lanes take one layer at a time. A staged layer is released once every
  // edge released before it, of either slot, has been taken by its lane, and
  // no sooner than n_m + n_m / 4 cycles after the previous release. A row of
  // up to four edges holds the lane's VN engines for n_m cycles, so the gap
  // keeps the engines below full load and a layer does not queue behind the
  // one before it. The slots take turns.
  localparam int GAP_W = NM_W + 1;
  localparam logic [GAP_W-1:0] GAP_ONE = 1;

  logic                  lanes_quiet;
  logic                  lanes_quiet_q;
  logic [GAP_W-1:0]      gap_q;
  logic [SLOT_IDX_W-1:0] last_grant_q;
  logic [SLOT_IDX_W-1:0] grant_slot;
  logic [NM_W-1:0]       grant_nm;

  assign lanes_quiet = !(|release_grant) && !(|slot_flowing) && !(|slot_lane_valid) && (gap_q <= GAP_ONE);

  // ---------------------------------------------------------------------------
  // Round robin
  // ---------------------------------------------------------------------------
  always_comb begin
    logic found;
    found         = 1'b0;
    grant_slot    = last_grant_q;
    release_grant = '0;
    for (int k = 1; k <= NUM_DEC_SLOTS; k++) begin
      int candidate;
      candidate = int'(last_grant_q) + k;
      if (candidate >= NUM_DEC_SLOTS) begin
        candidate = candidate - NUM_DEC_SLOTS;
      end
      if (!found && release_want[candidate]) begin
        found      = 1'b1;
        grant_slot = SLOT_IDX_W'(candidate);
      end
    end
    if (found && lanes_quiet_q) begin
      release_grant[grant_slot] = 1'b1;
    end
  end

  assign grant_nm = slot_nm[grant_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_quiet_q <= 1'b0;
      gap_q         <= '0;
      last_grant_q  <= '0;
    end else begin
      lanes_quiet_q <= lanes_quiet;
      if (|release_grant) begin
        gap_q        <= GAP_W'(grant_nm) + GAP_W'(grant_nm >> 2) - GAP_ONE;
        last_grant_q <= grant_slot;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - GAP_ONE;
      end
    end
  end

endmodule
