// =============================================================================
// spb_former_half_sort.sv : rank sort of one half-symbol list
// =============================================================================

// Every value counts the values that sort ahead of it (lower key, or equal key
// and lower value) and lands at that rank. Keys are distinct once the value is
// appended, so the ranks form a permutation. Four stages, no reset.
module spb_former_half_sort
  import spb_former_pkg::*;
(
  input  logic                                           clk,
  input  logic                                           advance,
  input  logic           [HALF_SIZE-1:0][HALF_KEY_W-1:0] key,
  output spb_half_cost_t [HALF_SIZE-1:0]                 sorted_cost,
  output spb_half_t      [HALF_SIZE-1:0]                 sorted_value
);

  localparam int GROUPS = 3;
  localparam int GROUP_SIZE = (HALF_SIZE + GROUPS - 1) / GROUPS;
  localparam int COUNT_W = $clog2(GROUP_SIZE + 1);

  // Groups and rank width
  if (GROUPS * GROUP_SIZE < HALF_SIZE || (GROUPS - 1) * GROUP_SIZE >= HALF_SIZE) begin : g_groups_bad
    $error("spb_former_half_sort: GROUPS count groups of GROUP_SIZE must cover the list with none empty");
  end
  if (HALF_SIZE > (1 << HALF_BITS)) begin : g_rank_bad
    $error("spb_former_half_sort: a rank must fit in HALF_BITS");
  end

  typedef logic [HALF_SIZE-1:0] flags_t;

  function automatic logic [COUNT_W-1:0] count_ones(flags_t bits, int low, int high);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int b = low; b < high && b < HALF_SIZE; b++) begin
      count = count + COUNT_W'(bits[b]);
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Pairwise compare
  // ---------------------------------------------------------------------------
  flags_t         [HALF_SIZE-1:0] ahead;
  flags_t         [HALF_SIZE-1:0] ahead_q1;
  spb_half_cost_t [HALF_SIZE-1:0] cost_q1;

  always_comb begin
    ahead = '0;
    for (int i = 0; i < HALF_SIZE; i++) begin
      for (int j = 0; j < i; j++) begin
        ahead[i][j] = key[j] <= key[i];
        ahead[j][i] = !ahead[i][j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      ahead_q1 <= ahead;
      for (int i = 0; i < HALF_SIZE; i++) begin
        cost_q1[i] <= key[i][HALF_COST_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rank count
  // ---------------------------------------------------------------------------
  logic           [HALF_SIZE-1:0][GROUPS-1:0][COUNT_W-1:0] part_q2;
  spb_half_cost_t [HALF_SIZE-1:0]                          cost_q2;
  spb_half_t      [HALF_SIZE-1:0]                          rank_q3;
  spb_half_cost_t [HALF_SIZE-1:0]                          cost_q3;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 0; i < HALF_SIZE; i++) begin
        logic [HALF_BITS-1:0] rank;
        rank = '0;
        for (int g = 0; g < GROUPS; g++) begin
          part_q2[i][g] <= count_ones(ahead_q1[i], g * GROUP_SIZE, (g + 1) * GROUP_SIZE);
          rank = rank + HALF_BITS'(part_q2[i][g]);
        end
        rank_q3[i] <= rank;
      end
      cost_q2 <= cost_q1;
      cost_q3 <= cost_q2;
    end
  end

  // ---------------------------------------------------------------------------
  // Scatter to rank
  // ---------------------------------------------------------------------------
  spb_half_cost_t [HALF_SIZE-1:0] scatter_cost;
  spb_half_t      [HALF_SIZE-1:0] scatter_value;

  always_comb begin
    scatter_cost  = '0;
    scatter_value = '0;
    for (int r = 0; r < HALF_SIZE; r++) begin
      for (int i = 0; i < HALF_SIZE; i++) begin
        if (rank_q3[i] == HALF_BITS'(unsigned'(r))) begin
          scatter_cost[r]  = scatter_cost[r] | cost_q3[i];
          scatter_value[r] = scatter_value[r] | HALF_BITS'(unsigned'(i));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      sorted_cost  <= scatter_cost;
      sorted_value <= scatter_value;
    end
  end

endmodule
