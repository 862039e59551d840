// =============================================================================
// spb_core_ram_fifo.sv : RAM-backed FIFO with a registered head
// =============================================================================

module spb_core_ram_fifo #(
  parameter type T     = logic [7:0],
  parameter int  DEPTH = 8
) (
  input logic clk,
  input logic rst_n,

  input  logic push_valid,
  output logic push_ready,
  input  T     push_data,

  output logic pop_valid,
  input  logic pop_ready,
  output T     pop_data
);

  localparam int PW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int CW = $clog2(DEPTH + 1);
  localparam int HEAD_SLOTS = 2;
  localparam logic [CW-1:0] FULL = CW'(DEPTH);
  localparam logic [PW-1:0] LAST_PTR = PW'(DEPTH - 1);
  localparam logic [1:0] HEAD_FULL = 2'(HEAD_SLOTS);

  function automatic logic [PW-1:0] next_ptr(input logic [PW-1:0] ptr);
    if (ptr == LAST_PTR) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  // Entries past the two head registers wait in the RAM. A push goes straight
  // to the head while the RAM and its read pipeline are empty.
  logic [CW-1:0] count_q;
  logic [CW-1:0] ram_count_q;
  logic [PW-1:0] ram_head_q;
  logic [PW-1:0] ram_tail_q;
  logic          read_pending_q;
  logic [1:0]    head_count;
  logic          head_ready;
  logic          push;
  logic          pop;
  logic          push_direct;
  logic          push_ram;
  logic          ram_read;

  assign push_ready  = (count_q != FULL);
  assign push        = push_valid && push_ready;
  assign pop         = pop_valid && pop_ready;
  assign push_direct = push && (ram_count_q == '0) && !read_pending_q && head_ready;
  assign push_ram    = push && !push_direct;
  assign ram_read    = (ram_count_q != '0)
                    && ((head_count + 2'(read_pending_q) - 2'(pop)) < HEAD_FULL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q        <= '0;
      ram_count_q    <= '0;
      ram_head_q     <= '0;
      ram_tail_q     <= '0;
      read_pending_q <= 1'b0;
    end else begin
      count_q        <= count_q + CW'(push) - CW'(pop);
      ram_count_q    <= ram_count_q + CW'(push_ram) - CW'(ram_read);
      read_pending_q <= ram_read;
      if (push_ram) begin
        ram_tail_q <= next_ptr(ram_tail_q);
      end
      if (ram_read) begin
        ram_head_q <= next_ptr(ram_head_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // The RAM output is taken into the head in the cycle after the read, so the
  // macro never has to hold it.
  T ram_rd_data;

  spb_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH($bits(T))
  ) u_ram (
    .clk    (clk),
    .rd_req (ram_read),
    .rd_addr(ram_head_q),
    .rd_data(ram_rd_data),
    .wr_req (push_ram),
    .wr_addr(ram_tail_q),
    .wr_data(push_data)
  );

  // ---------------------------------------------------------------------------
  // Head registers
  // ---------------------------------------------------------------------------
  logic head_push;
  T     head_data;

  assign head_push = push_direct || read_pending_q;
  assign head_data = read_pending_q ? ram_rd_data : push_data;

  spb_core_fifo #(
    .T    (T),
    .DEPTH(HEAD_SLOTS)
  ) u_head (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (1'b0),
    .push_valid(head_push),
    .push_ready(head_ready),
    .push_data (head_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data)
  );

  assign head_count = 2'(pop_valid) + 2'(!head_ready);

endmodule
