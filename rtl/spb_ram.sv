// =============================================================================
// spb_ram.sv : single-port RAM wrapper
// =============================================================================

// Behavioural model of a one-port RAM without write mask. Read data is registered
// and appears one cycle after the request, like the ASAP7 fakeram macros that
// arrays above 4,096 bits map to. A write returns no read data. The register
// arrays hold read data until the next read but the macros do not, so callers
// register it in the cycle after the read. SPB_RAM_NO_HOLD makes the register
// arrays drop it after a cycle without a read, as the macro models do, for
// testbenches of units whose arrays are too small for macros.
module spb_ram #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 256,
  parameter int AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  input  logic             req,
  input  logic             we,
  input  logic [   AW-1:0] addr,
  input  logic [WIDTH-1:0] wdata,
  output logic [WIDTH-1:0] rdata
);

`ifdef SPB_SYNTH_MACROS
  localparam int REGISTER_BITS_MAX = 4096;
  localparam bit USE_MACROS = DEPTH * WIDTH > REGISTER_BITS_MAX;

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // The array is tiled with the one fakeram7 macro whose tiles cost least. A
  // tile costs its outline grown by the 2 um halo (um2) plus a flat charge for
  // its pins and power hookup, a heuristic that favours a few large macros over
  // many small ones of nearly the same area.
  localparam int KINDS = 9;
  localparam int KIND_256X256 = 0;
  localparam int KIND_64X256 = 1;
  localparam int KIND_2048X39 = 2;
  localparam int KIND_256X34 = 3;
  localparam int KIND_256X32 = 4;
  localparam int KIND_128X64 = 5;
  localparam int KIND_64X28 = 6;
  localparam int KIND_64X25 = 7;
  localparam int KIND_64X21 = 8;

  localparam int KIND_DEPTH[KINDS] = '{256, 64, 2048, 256, 256, 128, 64, 64, 64};
  localparam int KIND_WIDTH[KINDS] = '{256, 256, 39, 34, 32, 64, 28, 25, 21};
  localparam int KIND_AREA[KINDS] = '{3278, 1892, 4151, 595, 569, 530, 186, 171, 145};
  localparam int TILE_CHARGE = 250;

  function automatic int tiling_cost(input int kind);
    return ((DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind])
        * ((WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind])
        * (KIND_AREA[kind] + TILE_CHARGE);
  endfunction

  function automatic int cheapest_kind();
    int best = 0;
    for (int kind = 1; kind < KINDS; kind++) begin
      if (tiling_cost(kind) < tiling_cost(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_register
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (req && we) begin
        mem[addr] <= wdata;
      end
    end

`ifdef SPB_RAM_NO_HOLD
    always_ff @(posedge clk) begin
      rdata <= (req && !we) ? mem[addr] : 'x;
    end
`else
    always_ff @(posedge clk) begin
      if (req && !we) begin
        rdata <= mem[addr];
      end
    end
`endif
  end

`ifdef SPB_SYNTH_MACROS
  if (USE_MACROS) begin : g_macro
    localparam int KIND = cheapest_kind();
    localparam int TILE_DEPTH = KIND_DEPTH[KIND];
    localparam int TILE_WIDTH = KIND_WIDTH[KIND];
    localparam int TILE_AW = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * TILE_WIDTH;

    // -------------------------------------------------------------------------
    // Address split and read select
    // -------------------------------------------------------------------------
    // The macros drive read data only in the cycle after a read, so the row
    // select is registered for that cycle and the data is not held here.
    logic [TILE_AW-1:0]  tile_addr;
    logic [ROW_W-1:0]    row;
    logic [ROW_W-1:0]    row_q;
    logic [PADDED_W-1:0] wdata_padded;
    logic [PADDED_W-1:0] row_rdata [ROWS];

    assign tile_addr    = TILE_AW'(addr);
    assign row          = ROW_W'(addr >> TILE_AW);
    assign wdata_padded = PADDED_W'(wdata);

    always_ff @(posedge clk) begin
      if (req && !we) begin
        row_q <= row;
      end
    end

    assign rdata = row_rdata[row_q][WIDTH-1:0];

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic                  tile_ce;
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_ce                                = req && row == ROW_W'(unsigned'(r));
        assign tile_wdata                             = wdata_padded[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (KIND)
          KIND_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          KIND_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          KIND_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          KIND_256X34: begin : g_256x34
            fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          KIND_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          KIND_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          KIND_64X28: begin : g_64x28
            fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          KIND_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
          KIND_64X21: begin : g_64x21
            fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end
  end
`endif

endmodule
