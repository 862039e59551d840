// =============================================================================
// spb_core_ram_fifo.sv : RAM FIFO with registered output
// =============================================================================

// Entries wait in a one-read one-write RAM. Two output registers take the read
// data, so a pop every cycle is sustained across the one-cycle read latency.
// A read never targets the address being written, because the RAM is read
// only while it holds an entry and written only while it has room.
module spb_core_ram_fifo #(
  parameter int WIDTH = 64,
  parameter int DEPTH = 32
) (
  input  logic             clk,
  input  logic             rst_n,

  input  logic             push_valid,
  output logic             push_ready,
  input  logic [WIDTH-1:0] push_data,

  output logic             pop_valid,
  input  logic             pop_ready,
  output logic [WIDTH-1:0] pop_data
);

  localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int CW = $clog2(DEPTH + 1);

  localparam logic [CW-1:0] FULL     = CW'(DEPTH);
  localparam logic [AW-1:0] LAST_PTR = AW'(DEPTH - 1);

  function automatic logic [AW-1:0] next_ptr(input logic [AW-1:0] ptr);
    if (ptr == LAST_PTR) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // RAM pointers
  // ---------------------------------------------------------------------------
  logic [AW-1:0]    wr_ptr_q;
  logic [AW-1:0]    rd_ptr_q;
  logic [CW-1:0]    ram_count_q;
  logic             rd_pending_q;
  logic [1:0]       out_count_q;
  logic             out_head_q;
  logic             push;
  logic             pop;
  logic             rd_req;
  logic [1:0]       out_after_pop;
  logic [WIDTH-1:0] rd_data;

  assign push_ready    = ram_count_q != FULL;
  assign push          = push_valid && push_ready;
  assign pop_valid     = out_count_q != '0;
  assign pop           = pop_valid && pop_ready;
  assign out_after_pop = out_count_q + 2'(rd_pending_q) - 2'(pop);
  assign rd_req        = ram_count_q != '0 && out_after_pop < 2'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_count_q  <= '0;
      rd_pending_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (rd_req) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      ram_count_q  <= ram_count_q + CW'(push) - CW'(rd_req);
      rd_pending_q <= rd_req;
    end
  end

  spb_ram_1r1w #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH)
  ) u_ram (
    .clk     (clk),
    .rd_req  (rd_req),
    .rd_addr (rd_ptr_q),
    .rd_data (rd_data),
    .wr_req  (push),
    .wr_addr (wr_ptr_q),
    .wr_data (push_data)
  );

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] out_q [2];
  logic             out_write_index;

  assign out_write_index = out_head_q ^ out_count_q[0];
  assign pop_data        = out_q[out_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
      out_head_q  <= 1'b0;
    end else begin
      out_count_q <= out_after_pop;
      if (pop) begin
        out_head_q <= !out_head_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_pending_q) begin
      out_q[out_write_index] <= rd_data;
    end
  end

endmodule
