// =============================================================================
// spb_former_front.sv : former front end, LLRs to sorted half lists
// =============================================================================

// One front end serves the eight lanes, which together take at most about one
// symbol every two cycles, so it sorts one half symbol per cycle. Every stage
// moves on one enable.
module spb_former_front
  import spb_pkg::*;
  import spb_former_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frame start
  input  logic               frame_valid,
  output logic               frame_ready,
  input  logic [FRAME_W-1:0] frame_id,
  input  logic               frame_gf256,
  input  logic [   NM_W-1:0] frame_nm,
  input  logic [ COST_W-1:0] frame_offset,
  input  logic [  COL_W-1:0] frame_n,

  // LLR beats
  input  logic                                llr_valid,
  output logic                                llr_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_data,
  input  logic                                llr_last,
  input  logic                                llr_abort,

  // Symbol records
  output logic            sym_valid,
  input  logic            sym_ready,
  output spb_former_sym_t sym,

  // Frame input state
  output logic input_busy,
  output logic input_abort
);

  localparam int SORT_DEPTH = 4;

  typedef logic [HALF_BITS-1:0][LLR_W-1:0] half_llr_t;
  typedef logic [HALF_BITS-1:0][MAG_W-1:0] half_mag_t;
  typedef logic [1:0][MAG_W:0] half_pair_t;
  typedef logic [HALF_BITS-1:0] half_hard_t;
  typedef logic [HALF_SIZE-1:0][HALF_KEY_W-1:0] half_keys_t;

  // One item per cycle goes down the pipeline, the low half of a symbol and
  // then its high half, so one sorter serves both halves.
  typedef struct packed {
    logic             high;
    spb_former_meta_t meta;
  } item_t;

  logic advance;
  logic gear_advance;

  assign advance = !sym_valid || sym_ready;

  // ---------------------------------------------------------------------------
  // Gearbox
  // ---------------------------------------------------------------------------
  logic                                gear_valid_q0;
  spb_former_meta_t                    gear_meta_q0;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] gear_llr_q0;
  logic                                gear_high_q0;

  // The gearbox holds its symbol while the low half goes down
  assign gear_advance = advance && (!gear_valid_q0 || gear_high_q0);

  spb_former_gearbox u_gearbox (
    .clk         (clk),
    .rst_n       (rst_n),
    .frame_valid (frame_valid),
    .frame_ready (frame_ready),
    .frame_id    (frame_id),
    .frame_gf256 (frame_gf256),
    .frame_nm    (frame_nm),
    .frame_offset(frame_offset),
    .frame_n     (frame_n),
    .llr_valid   (llr_valid),
    .llr_ready   (llr_ready),
    .llr_data    (llr_data),
    .llr_last    (llr_last),
    .llr_abort   (llr_abort),
    .advance     (gear_advance),
    .sym_valid   (gear_valid_q0),
    .sym_meta    (gear_meta_q0),
    .sym_llr     (gear_llr_q0),
    .input_busy  (input_busy),
    .input_abort (input_abort)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear_high_q0 <= 1'b0;
    end else if (advance && gear_valid_q0) begin
      gear_high_q0 <= !gear_high_q0;
    end
  end

  // ---------------------------------------------------------------------------
  // Hard bits and magnitudes
  // ---------------------------------------------------------------------------
  // GF(64) halves take bits 2:0 and 5:3 and leave their top bit at magnitude 0.
  function automatic logic [MAG_W-1:0] magnitude(logic [LLR_W-1:0] llr);
    logic [MAG_W-1:0] low;
    low = llr[MAG_W-1:0];
    if (!llr[LLR_W-1]) begin
      return low;
    end
    if (low == '0) begin
      return '1;
    end
    return ~low + MAG_W'(1'b1);
  endfunction

  half_llr_t  half_llr;
  item_t      item_q0;
  logic       valid_q1;
  item_t      item_q1;
  half_mag_t  mag_q1;
  half_hard_t hard_q1;

  assign item_q0.high = gear_high_q0;
  assign item_q0.meta = gear_meta_q0;

  always_comb begin
    half_llr = '0;
    case ({
      gear_meta_q0.gf256, gear_high_q0
    })
      2'b11:   half_llr      = gear_llr_q0[7:4];
      2'b10:   half_llr      = gear_llr_q0[3:0];
      2'b01:   half_llr[2:0] = gear_llr_q0[5:3];
      default: half_llr[2:0] = gear_llr_q0[2:0];
    endcase
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      item_q1 <= item_q0;
      for (int b = 0; b < HALF_BITS; b++) begin
        mag_q1[b]  <= magnitude(half_llr[b]);
        hard_q1[b] <= half_llr[b][LLR_W-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bit-pair sums
  // ---------------------------------------------------------------------------
  logic       valid_q2;
  item_t      item_q2;
  half_mag_t  mag_q2;
  half_hard_t hard_q2;
  half_pair_t pair_q2;

  always_ff @(posedge clk) begin
    if (advance) begin
      item_q2    <= item_q1;
      mag_q2     <= mag_q1;
      hard_q2    <= hard_q1;
      pair_q2[0] <= {1'b0, mag_q1[0]} + {1'b0, mag_q1[1]};
      pair_q2[1] <= {1'b0, mag_q1[2]} + {1'b0, mag_q1[3]};
    end
  end

  // ---------------------------------------------------------------------------
  // Half-value costs
  // ---------------------------------------------------------------------------
  function automatic logic [MAG_W:0] pair_cost(logic [1:0] flips, logic [MAG_W-1:0] first, logic [MAG_W-1:0] second,
                                               logic [MAG_W:0] both);
    case (flips)
      2'b00:   return '0;
      2'b01:   return {1'b0, first};
      2'b10:   return {1'b0, second};
      default: return both;
    endcase
  endfunction

  logic       valid_q3;
  item_t      item_q3;
  half_keys_t key_q3;

  always_ff @(posedge clk) begin
    if (advance) begin
      item_q3 <= item_q2;
      for (int v = 0; v < HALF_SIZE; v++) begin
        logic [HALF_BITS-1:0] flips;
        flips = HALF_BITS'(unsigned'(v)) ^ hard_q2;
        key_q3[v][HALF_COST_W-1:0] <=
            {1'b0, pair_cost(flips[1:0], mag_q2[0], mag_q2[1], pair_q2[0])}
          + {1'b0, pair_cost(flips[3:2], mag_q2[2], mag_q2[3], pair_q2[1])};
        key_q3[v][HALF_COST_W] <= !item_q2.meta.gf256 && v >= (HALF_SIZE / 2);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Half sort, both halves in turn
  // ---------------------------------------------------------------------------
  spb_half_cost_t [HALF_SIZE-1:0] sorted_cost;
  spb_half_t      [HALF_SIZE-1:0] sorted_value;

  spb_former_half_sort u_sort (
    .clk         (clk),
    .advance     (advance),
    .key         (key_q3),
    .sorted_cost (sorted_cost),
    .sorted_value(sorted_value)
  );

  logic  [SORT_DEPTH-1:0] valid_sort_q;
  item_t [SORT_DEPTH-1:0] item_sort_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      item_sort_q[0] <= item_q3;
      for (int d = 1; d < SORT_DEPTH; d++) begin
        item_sort_q[d] <= item_sort_q[d-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Low half held for its high half
  // ---------------------------------------------------------------------------
  logic                           sort_valid;
  item_t                          sort_out;
  logic                           low_take;
  logic                           high_take;
  spb_half_cost_t [HALF_SIZE-1:0] low_cost_q;
  spb_half_t      [HALF_SIZE-1:0] low_value_q;

  assign sort_valid = valid_sort_q[SORT_DEPTH-1];
  assign sort_out   = item_sort_q[SORT_DEPTH-1];
  assign low_take   = advance && sort_valid && !sort_out.high;
  assign high_take  = advance && sort_valid && sort_out.high;

  always_ff @(posedge clk) begin
    if (low_take) begin
      low_cost_q  <= sorted_cost;
      low_value_q <= sorted_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Load costs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (high_take) begin
      sym.meta       <= sort_out.meta;
      sym.low_cost   <= low_cost_q;
      sym.low_value  <= low_value_q;
      sym.high_cost  <= sorted_cost;
      sym.high_value <= sorted_value;
      for (int i = 0; i < HALF_SIZE; i++) begin
        sym.first_cost[i]  <= {1'b0, low_cost_q[i]} + {1'b0, sorted_cost[0]};
        sym.second_cost[i] <= {1'b0, low_cost_q[i]} + {1'b0, sorted_cost[1]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid bits
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1     <= 1'b0;
      valid_q2     <= 1'b0;
      valid_q3     <= 1'b0;
      valid_sort_q <= '0;
      sym_valid    <= 1'b0;
    end else if (advance) begin
      valid_q1     <= gear_valid_q0;
      valid_q2     <= valid_q1;
      valid_q3     <= valid_q2;
      valid_sort_q <= {valid_sort_q[SORT_DEPTH-2:0], valid_q3};
      sym_valid    <= sort_valid && sort_out.high;
    end
  end

endmodule
