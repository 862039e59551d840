// =============================================================================
// spb_decision_queue.sv : U messages waiting for their decision
// =============================================================================

module spb_decision_queue
  import spb_pkg::*;
#(
  parameter int DEPTH = 32
) (
  input logic clk,
  input logic rst_n,

  input  logic     push_valid,
  output logic     push_ready,
  input  spb_msg_t push_data,

  output logic     pop_valid,
  input  logic     pop_ready,
  output spb_msg_t pop_data
);

  spb_core_ram_fifo #(
    .T    (spb_msg_t),
    .DEPTH(DEPTH)
  ) u_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data)
  );

endmodule
