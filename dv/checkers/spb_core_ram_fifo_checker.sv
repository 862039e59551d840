// =============================================================================
// spb_core_ram_fifo_checker.sv : assertions of the RAM FIFO
// =============================================================================

module spb_core_ram_fifo_checker #(
  parameter int WIDTH = 64,
  parameter int DEPTH = 32,
  parameter int AW    = 5,
  parameter int CW    = 6
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             push_valid,
  input  logic             push_ready,
  input  logic [WIDTH-1:0] push_data,
  input  logic             pop_valid,
  input  logic             pop_ready,
  input  logic [WIDTH-1:0] pop_data,
  input  logic             rd_req,
  input  logic [AW-1:0]    rd_ptr_q,
  input  logic             push,
  input  logic [AW-1:0]    wr_ptr_q,
  input  logic [CW-1:0]    ram_count_q,
  input  logic             rd_pending_q,
  input  logic [1:0]       out_count_q
);

  // ---------------------------------------------------------------------------
  // Order of entries
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] entries [$];
  logic [WIDTH-1:0] head_q;
  logic             head_known_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries.delete();
      head_known_q <= 1'b0;
    end else begin
      if (pop_valid && pop_ready && entries.size() != 0) begin
        void'(entries.pop_front());
      end
      if (push_valid && push_ready) begin
        entries.push_back(push_data);
      end
      head_known_q <= entries.size() != 0;
      if (entries.size() != 0) begin
        head_q <= entries[0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_pop_order: assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid |-> head_known_q && pop_data == head_q);

  a_pop_hold: assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid && !pop_ready |=> pop_valid && $stable(pop_data));

  a_ram_count: assert property (@(posedge clk) disable iff (!rst_n)
    int'(ram_count_q) <= DEPTH);

  a_out_count: assert property (@(posedge clk) disable iff (!rst_n)
    out_count_q <= 2'd2 && !(rd_pending_q && out_count_q == 2'd2));

  a_no_read_of_write: assert property (@(posedge clk) disable iff (!rst_n)
    rd_req && push |-> rd_ptr_q != wr_ptr_q);

  a_read_filled: assert property (@(posedge clk) disable iff (!rst_n)
    rd_req |-> ram_count_q != '0);

  c_full: cover property (@(posedge clk) disable iff (!rst_n) !push_ready && push_valid);
  c_pop_every_cycle: cover property (@(posedge clk) disable iff (!rst_n)
    pop_valid && pop_ready ##1 pop_valid && pop_ready ##1 pop_valid && pop_ready);

endmodule
