// =============================================================================
// spb_former_front.sv : former front end, LLRs to sorted half lists
// =============================================================================

// One front end serves the eight lanes, which together take fewer than one
// symbol per cycle. Every stage moves on one enable.
module spb_former_front
  import spb_pkg::*;
  import spb_former_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,

  // Frame start
  input  logic                                frame_valid,
  output logic                                frame_ready,
  input  logic [FRAME_W-1:0]                  frame_id,
  input  logic                                frame_gf256,
  input  logic [NM_W-1:0]                     frame_nm,
  input  logic [COST_W-1:0]                   frame_offset,
  input  logic [COL_W-1:0]                    frame_n,

  // LLR beats
  input  logic                                llr_valid,
  output logic                                llr_ready,
  input  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_data,
  input  logic                                llr_last,
  input  logic                                llr_abort,

  // Symbol records
  output logic                                sym_valid,
  input  logic                                sym_ready,
  output spb_former_sym_t                     sym,

  // Frame input state
  output logic                                input_busy,
  output logic                                input_abort
);

  localparam int HALVES     = 2;
  localparam int SORT_DEPTH = 4;
  localparam int LOW        = 0;
  localparam int HIGH       = 1;

  typedef logic [HALF_BITS-1:0][LLR_W-1:0]      half_llr_t;
  typedef logic [HALF_BITS-1:0][MAG_W-1:0]      half_mag_t;
  typedef logic [1:0][MAG_W:0]                  half_pair_t;
  typedef logic [HALF_BITS-1:0]                 half_hard_t;
  typedef logic [HALF_SIZE-1:0][HALF_KEY_W-1:0] half_keys_t;

  logic advance;

  assign advance = !sym_valid || sym_ready;

  // ---------------------------------------------------------------------------
  // Gearbox
  // ---------------------------------------------------------------------------
  logic                                gear_valid_q0;
  spb_former_meta_t                    gear_meta_q0;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] gear_llr_q0;

  spb_former_gearbox u_gearbox (
    .clk          (clk),
    .rst_n        (rst_n),
    .frame_valid  (frame_valid),
    .frame_ready  (frame_ready),
    .frame_id     (frame_id),
    .frame_gf256  (frame_gf256),
    .frame_nm     (frame_nm),
    .frame_offset (frame_offset),
    .frame_n      (frame_n),
    .llr_valid    (llr_valid),
    .llr_ready    (llr_ready),
    .llr_data     (llr_data),
    .llr_last     (llr_last),
    .llr_abort    (llr_abort),
    .advance      (advance),
    .sym_valid    (gear_valid_q0),
    .sym_meta     (gear_meta_q0),
    .sym_llr      (gear_llr_q0),
    .input_busy   (input_busy),
    .input_abort  (input_abort)
  );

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

  half_llr_t        [HALVES-1:0] split;
  logic                          valid_q1;
  spb_former_meta_t              meta_q1;
  half_mag_t        [HALVES-1:0] mag_q1;
  half_hard_t       [HALVES-1:0] hard_q1;

  always_comb begin
    split = '0;
    if (gear_meta_q0.gf256) begin
      split[LOW]  = gear_llr_q0[3:0];
      split[HIGH] = gear_llr_q0[7:4];
    end else begin
      split[LOW][2:0]  = gear_llr_q0[2:0];
      split[HIGH][2:0] = gear_llr_q0[5:3];
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      meta_q1 <= gear_meta_q0;
      for (int h = 0; h < HALVES; h++) begin
        for (int b = 0; b < HALF_BITS; b++) begin
          mag_q1[h][b]  <= magnitude(split[h][b]);
          hard_q1[h][b] <= split[h][b][LLR_W-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bit-pair sums
  // ---------------------------------------------------------------------------
  logic                          valid_q2;
  spb_former_meta_t              meta_q2;
  half_mag_t        [HALVES-1:0] mag_q2;
  half_hard_t       [HALVES-1:0] hard_q2;
  half_pair_t       [HALVES-1:0] pair_q2;

  always_ff @(posedge clk) begin
    if (advance) begin
      meta_q2 <= meta_q1;
      mag_q2  <= mag_q1;
      hard_q2 <= hard_q1;
      for (int h = 0; h < HALVES; h++) begin
        pair_q2[h][0] <= {1'b0, mag_q1[h][0]} + {1'b0, mag_q1[h][1]};
        pair_q2[h][1] <= {1'b0, mag_q1[h][2]} + {1'b0, mag_q1[h][3]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Half-value costs
  // ---------------------------------------------------------------------------
  function automatic logic [MAG_W:0] pair_cost(logic [1:0] flips, logic [MAG_W-1:0] first,
                                               logic [MAG_W-1:0] second, logic [MAG_W:0] both);
    case (flips)
      2'b00:   return '0;
      2'b01:   return {1'b0, first};
      2'b10:   return {1'b0, second};
      default: return both;
    endcase
  endfunction

  logic                          valid_q3;
  spb_former_meta_t              meta_q3;
  half_keys_t       [HALVES-1:0] key_q3;

  always_ff @(posedge clk) begin
    if (advance) begin
      meta_q3 <= meta_q2;
      for (int h = 0; h < HALVES; h++) begin
        for (int v = 0; v < HALF_SIZE; v++) begin
          logic [HALF_BITS-1:0] flips;
          flips = HALF_BITS'(unsigned'(v)) ^ hard_q2[h];
          key_q3[h][v][HALF_COST_W-1:0] <=
              {1'b0, pair_cost(flips[1:0], mag_q2[h][0], mag_q2[h][1], pair_q2[h][0])}
            + {1'b0, pair_cost(flips[3:2], mag_q2[h][2], mag_q2[h][3], pair_q2[h][1])};
          key_q3[h][v][HALF_COST_W] <= !meta_q2.gf256 && v >= (HALF_SIZE / 2);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Half sorts
  // ---------------------------------------------------------------------------
  spb_half_cost_t [HALVES-1:0][HALF_SIZE-1:0] sorted_cost;
  spb_half_t      [HALVES-1:0][HALF_SIZE-1:0] sorted_value;

  for (genvar h = 0; h < HALVES; h++) begin : g_sort
    spb_former_half_sort u_sort (
      .clk          (clk),
      .advance      (advance),
      .key          (key_q3[h]),
      .sorted_cost  (sorted_cost[h]),
      .sorted_value (sorted_value[h])
    );
  end

  spb_former_meta_t [SORT_DEPTH-1:0] meta_sort_q;
  logic             [SORT_DEPTH-1:0] valid_sort_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      meta_sort_q[0] <= meta_q3;
      for (int d = 1; d < SORT_DEPTH; d++) begin
        meta_sort_q[d] <= meta_sort_q[d - 1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Load costs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (advance) begin
      sym.meta       <= meta_sort_q[SORT_DEPTH-1];
      sym.low_cost   <= sorted_cost[LOW];
      sym.low_value  <= sorted_value[LOW];
      sym.high_cost  <= sorted_cost[HIGH];
      sym.high_value <= sorted_value[HIGH];
      for (int i = 0; i < HALF_SIZE; i++) begin
        sym.first_cost[i]  <= {1'b0, sorted_cost[LOW][i]} + {1'b0, sorted_cost[HIGH][0]};
        sym.second_cost[i] <= {1'b0, sorted_cost[LOW][i]} + {1'b0, sorted_cost[HIGH][1]};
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
      sym_valid    <= valid_sort_q[SORT_DEPTH-1];
    end
  end

endmodule
