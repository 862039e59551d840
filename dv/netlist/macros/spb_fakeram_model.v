// =============================================================================
// spb_fakeram_model.v : one-port ASAP7 fakeram behaviour
// =============================================================================

// Behaviour follows the pins and arcs of the fakeram7 LIB views: one clock,
// ce_in/we_in/addr_in/wd_in sampled on the rising edge, rd_out launched by the
// same edge. The views give no read data for a write or an idle cycle, and the
// platform's own behavioural model drives X after an idle cycle, so rd_out is
// X after every cycle that is not a read. A write stores the whole word (the
// platform model ORs it into the old word, which the LIB write arc does not
// describe). An unknown enable or address corrupts the whole array, as the
// platform model does.
module spb_fakeram_model #(
  parameter DEPTH      = 256,
  parameter WIDTH      = 256,
  parameter ADDR_WIDTH = 8
) (
  input                   clk,
  input                   ce_in,
  input                   we_in,
  input  [ADDR_WIDTH-1:0] addr_in,
  input  [     WIDTH-1:0] wd_in,
  output [     WIDTH-1:0] rd_out
);

  reg     [WIDTH-1:0] mem    [0:DEPTH-1];
  reg     [WIDTH-1:0] rd_q;
  integer             index;

  assign rd_out = rd_q;

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_q <= mem[addr_in];
    end else begin
      rd_q <= {WIDTH{1'bx}};
    end

    if (ce_in !== 1'b0 && (we_in !== 1'b0 || ce_in !== 1'b1)) begin
      if (ce_in !== 1'b1 || we_in !== 1'b1 || ^addr_in === 1'bx) begin
        if (we_in !== 1'b0) begin
          for (index = 0; index < DEPTH; index = index + 1) begin
            mem[index] <= {WIDTH{1'bx}};
          end
        end
      end else begin
        mem[addr_in] <= wd_in;
      end
    end
  end

endmodule
