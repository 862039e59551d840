// =============================================================================
// asap7_flops.v : ASAP7 flop models for Verilator
// =============================================================================

// In Verilator the platform's reset flop passes its new value to a flop that it
// feeds directly in the same clock edge, so a reset synchronizer ends a cycle
// early. These models take the place of the platform's sequential file there,
// with the flops that synthesis uses.

`timescale 1ns / 10ps

module DFFASRHQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      RESETN,
  input      SETN,
  input      CLK
);

  // The Liberty view gives set priority when both are asserted
  always @(posedge CLK or negedge RESETN or negedge SETN)
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;

endmodule

module DFFHQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule
