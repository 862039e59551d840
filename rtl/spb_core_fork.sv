// =============================================================================
// spb_core_fork.sv : one handshake to several consumers
// =============================================================================

module spb_core_fork #(
  parameter int N = 2
) (
  input logic clk,
  input logic rst_n,

  input  logic in_valid,
  output logic in_ready,

  output logic [N-1:0] out_valid,
  input  logic [N-1:0] out_ready
);

  logic [N-1:0] taken_q;
  logic [N-1:0] done;

  assign out_valid = {N{in_valid}} & ~taken_q;
  assign done      = taken_q | out_ready;
  assign in_ready  = &done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else if (in_valid && in_ready) begin
      taken_q <= '0;
    end else begin
      taken_q <= taken_q | (out_valid & out_ready);
    end
  end

endmodule
