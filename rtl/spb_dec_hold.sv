// =============================================================================
// spb_dec_hold.sv : decisions held until their layer retires
// =============================================================================

module spb_dec_hold
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Decisions from the lanes
  input logic      [NUM_LANES-1:0]                 wr_valid,
  input logic      [NUM_LANES-1:0][SLOT_IDX_W-1:0] wr_slot,
  input logic      [NUM_LANES-1:0][    HOLD_W-1:0] wr_hold,
  input logic      [NUM_LANES-1:0][     POS_W-1:0] wr_pos,
  input spb_hold_t [NUM_LANES-1:0]                 wr_data,

  // Walk reads of the slots
  input  logic      [NUM_DEC_SLOTS-1:0]              rd_valid,
  output logic      [NUM_DEC_SLOTS-1:0]              rd_ready,
  input  logic      [NUM_DEC_SLOTS-1:0][ LANE_W-1:0] rd_lane,
  input  logic      [NUM_DEC_SLOTS-1:0][HOLD_AW-1:0] rd_addr,
  output spb_hold_t [    NUM_LANES-1:0]              rd_data
);

  localparam int SLOT_AW = SLOT_IDX_W + HOLD_AW;

  // ---------------------------------------------------------------------------
  // Read arbitration
  // ---------------------------------------------------------------------------
  // Slots that read one lane in the same cycle are served round robin, with
  // the first choice moving on every cycle.
  logic [SLOT_IDX_W-1:0]                first_q;
  logic [NUM_LANES-1:0]                 lane_read;
  logic [NUM_LANES-1:0][SLOT_AW-1:0]    lane_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
    end else if (first_q == SLOT_IDX_W'(unsigned'(NUM_DEC_SLOTS - 1))) begin
      first_q <= '0;
    end else begin
      first_q <= first_q + 1'b1;
    end
  end

  always_comb begin
    rd_ready  = '0;
    lane_read = '0;
    lane_addr = '0;
    for (int step = 0; step < NUM_DEC_SLOTS; step++) begin
      int slot;
      slot = int'(first_q) + step;
      if (slot >= NUM_DEC_SLOTS) begin
        slot = slot - NUM_DEC_SLOTS;
      end
      if (rd_valid[slot] && !lane_read[rd_lane[slot]]) begin
        rd_ready[slot]           = 1'b1;
        lane_read[rd_lane[slot]] = 1'b1;
        lane_addr[rd_lane[slot]] = {SLOT_IDX_W'(unsigned'(slot)), rd_addr[slot]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Memories, one per lane
  // ---------------------------------------------------------------------------
  // Every lane can hand in a decision in the same cycle, so each lane has its
  // own write port. The slots share a lane's memory. A walk reads an entry only
  // after every result of its layer is in, so a read never meets a write of
  // the same entry.
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    spb_ram_1r1w #(
      .DEPTH(NUM_DEC_SLOTS * HOLD_SLOTS * (1 << POS_W)),
      .WIDTH($bits(spb_hold_t))
    ) u_ram (
      .clk    (clk),
      .rd_req (lane_read[l]),
      .rd_addr(lane_addr[l]),
      .rd_data(rd_data[l]),
      .wr_req (wr_valid[l]),
      .wr_addr({wr_slot[l], wr_hold[l], wr_pos[l]}),
      .wr_data(wr_data[l])
    );
  end

endmodule
