// =============================================================================
// spb_core_ram_fifo_checker.sv : assertions of the RAM FIFO
// =============================================================================

module spb_core_ram_fifo_checker #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 8,
  parameter int PW    = 3,
  parameter int CW    = 4
) (
  input logic             clk,
  input logic             rst_n,
  input logic             push_valid,
  input logic             push_ready,
  input logic [WIDTH-1:0] push_data,
  input logic             pop_valid,
  input logic             pop_ready,
  input logic [WIDTH-1:0] pop_data,
  input logic [   CW-1:0] count_q,
  input logic [   CW-1:0] ram_count_q,
  input logic [   PW-1:0] ram_head_q,
  input logic [   PW-1:0] ram_tail_q,
  input logic             ram_read,
  input logic             push_ram,
  input logic             read_pending_q,
  input logic [      1:0] head_count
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
  a_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> head_known_q && pop_data == head_q);

  a_pop_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && !pop_ready |=> pop_valid && $stable(pop_data));

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count_q) <= DEPTH && ram_count_q <= count_q);

  a_head_count :
  assert property (@(posedge clk) disable iff (!rst_n) head_count + 2'(read_pending_q) <= 2'd2);

  a_no_read_of_write :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read && push_ram |-> ram_head_q != ram_tail_q);

  a_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> ram_count_q != '0);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) !push_ready && push_valid);
  c_pop_every_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
    pop_valid && pop_ready ##1 pop_valid && pop_ready ##1 pop_valid && pop_ready);

endmodule
