// =============================================================================
// spb_ecn_sorter_fill_checker.sv : sorter results filled after the budget
// =============================================================================

module spb_ecn_sorter_fill_checker
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                load_valid,
  input logic                load_ready,
  input logic     [NM_W-1:0] load_nm,
  input logic                result_valid,
  input logic                result_ready,
  input spb_msg_t            result_msg
);

  // ---------------------------------------------------------------------------
  // n_m of each step in flight
  // ---------------------------------------------------------------------------
  int nm_queue [$];
  int result_nm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nm_queue.delete();
    end else begin
      if (result_valid && result_ready && nm_queue.size() != 0) begin
        void'(nm_queue.pop_front());
      end
      if (load_valid && load_ready) begin
        nm_queue.push_back(int'(load_nm));
      end
    end
  end

  always_comb begin
    result_nm = nm_queue.size() != 0 ? nm_queue[0] : 0;
  end

  // ---------------------------------------------------------------------------
  // Filled last entry
  // ---------------------------------------------------------------------------
  // The budget ran out short of n_m symbols when the last entry holds the
  // lowest symbol missing from the others at the compensation cost. A popped
  // entry can match this by chance, so the point is a cover and not a check.
  logic [255:0] used;
  int           lowest_free;
  logic         last_filled;

  always_comb begin
    used        = '0;
    lowest_free = -1;
    last_filled = 1'b0;
    if (result_nm >= 2) begin
      for (int k = 0; k < NM_MAX; k++) begin
        if (k < result_nm - 1) begin
          used[result_msg.entry[k].sym] = 1'b1;
        end
      end
      for (int s = 255; s >= 0; s--) begin
        if (!used[s]) begin
          lowest_free = s;
        end
      end
      last_filled = result_msg.entry[result_nm - 1].cost == result_msg.comp
                    && int'(result_msg.entry[result_nm - 1].sym) == lowest_free;
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_budget_fill :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && result_ready && last_filled);

endmodule
