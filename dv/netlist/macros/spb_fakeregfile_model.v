// =============================================================================
// spb_fakeregfile_model.v : 1R1W ASAP7 fakeregfile behaviour
// =============================================================================

// Behaviour follows the pins and arcs of the fakeregfile LIB views: a read
// port on rclk (ren_in, raddr_in, rdata_out) and a write port with a bit mask
// on wclk (wen_in, waddr_in, wdata_in, wmask_in). rdata_out is X after every
// rclk edge without a read, as in the platform's own 32x46 model (its other
// regfile models carry the one-port pins and were not used). A read of the
// word written on the same edge returns X, because the views give it no
// order. An unknown write enable or address corrupts the whole array.
module spb_fakeregfile_model #(
  parameter DEPTH      = 64,
  parameter WIDTH      = 64,
  parameter ADDR_WIDTH = 6
) (
  input                   rclk,
  input                   wclk,
  input                   ren_in,
  input  [ADDR_WIDTH-1:0] raddr_in,
  output [     WIDTH-1:0] rdata_out,
  input                   wen_in,
  input  [ADDR_WIDTH-1:0] waddr_in,
  input  [     WIDTH-1:0] wdata_in,
  input  [     WIDTH-1:0] wmask_in
);

  reg     [WIDTH-1:0] mem    [0:DEPTH-1];
  reg     [WIDTH-1:0] rd_q;
  integer             index;
  wire                collision;

  assign rdata_out = rd_q;
  assign collision = wen_in !== 1'b0 && (^waddr_in === 1'bx || waddr_in === raddr_in);

  // Read port
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx && !collision) begin
      rd_q <= mem[raddr_in];
    end else begin
      rd_q <= {WIDTH{1'bx}};
    end
  end

  // Write port
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (wen_in !== 1'b1 || ^waddr_in === 1'bx) begin
        for (index = 0; index < DEPTH; index = index + 1) begin
          mem[index] <= {WIDTH{1'bx}};
        end
      end else begin
        mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
      end
    end
  end

endmodule
