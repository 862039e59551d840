// =============================================================================
// spb_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

// Behavioural model of a RAM with one read port and one write port on one
// clock, without write mask. Read data is registered and appears one cycle
// after the read request. The register arrays hold it until the next read but
// the macros do not, so callers register it in that cycle. A read of the
// address that is written in the same cycle returns the old contents here but
// is undefined in the macros, so callers must never depend on it. Arrays above
// 4,096 bits map to the ASAP7 fakeregfile macros when SPB_SYNTH_MACROS is
// defined.
module spb_ram_1r1w #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 64,
  parameter int AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  input  logic             rd_req,
  input  logic [   AW-1:0] rd_addr,
  output logic [WIDTH-1:0] rd_data,
  input  logic             wr_req,
  input  logic [   AW-1:0] wr_addr,
  input  logic [WIDTH-1:0] wr_data
);

`ifdef SPB_SYNTH_MACROS
  localparam int REGISTER_BITS_MAX = 4096;
  localparam bit USE_MACROS = DEPTH * WIDTH > REGISTER_BITS_MAX;

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // Same cost rule as spb_ram: tile outline with halo plus a flat charge.
  localparam int KINDS = 3;
  localparam int KIND_128X64 = 0;
  localparam int KIND_64X64 = 1;
  localparam int KIND_32X46 = 2;

  localparam int KIND_DEPTH[KINDS] = '{128, 64, 32};
  localparam int KIND_WIDTH[KINDS] = '{64, 64, 46};
  localparam int KIND_AREA[KINDS] = '{281, 234, 102};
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
      if (wr_req) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_req) begin
        rd_data <= mem[rd_addr];
      end
    end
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
    logic [TILE_AW-1:0]  rd_tile_addr;
    logic [TILE_AW-1:0]  wr_tile_addr;
    logic [ROW_W-1:0]    rd_row;
    logic [ROW_W-1:0]    wr_row;
    logic [ROW_W-1:0]    rd_row_q;
    logic [PADDED_W-1:0] wr_data_padded;
    logic [PADDED_W-1:0] row_rd_data [ROWS];

    assign rd_tile_addr   = TILE_AW'(rd_addr);
    assign wr_tile_addr   = TILE_AW'(wr_addr);
    assign rd_row         = ROW_W'(rd_addr >> TILE_AW);
    assign wr_row         = ROW_W'(wr_addr >> TILE_AW);
    assign wr_data_padded = PADDED_W'(wr_data);

    always_ff @(posedge clk) begin
      if (rd_req) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data = row_rd_data[rd_row_q][WIDTH-1:0];

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic                  tile_ren;
        logic                  tile_wen;
        logic [TILE_WIDTH-1:0] tile_wr_data;
        logic [TILE_WIDTH-1:0] tile_rd_data;

        assign tile_ren                                 = rd_req && rd_row == ROW_W'(unsigned'(r));
        assign tile_wen                                 = wr_req && wr_row == ROW_W'(unsigned'(r));
        assign tile_wr_data                             = wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rd_data[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rd_data;

        case (KIND)
          KIND_128X64: begin : g_128x64
            fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd_data),
              .wen_in   (tile_wen),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
          KIND_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd_data),
              .wen_in   (tile_wen),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
          KIND_32X46: begin : g_32x46
            fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_ren),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd_data),
              .wen_in   (tile_wen),
              .waddr_in (wr_tile_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ({TILE_WIDTH{1'b1}})
            );
          end
        endcase
      end
    end
  end
`endif

endmodule
