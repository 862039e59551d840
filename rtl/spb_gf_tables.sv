// =============================================================================
// spb_gf_tables.sv : GF(2^m) log and antilog tables with inverse lookup
// =============================================================================

module spb_gf_tables
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Build request
  input  logic              build_valid,
  output logic              build_ready,
  input  logic              build_gf256,
  input  logic [POLY_W-1:0] build_poly,

  // Inverse lookup
  input  logic             lookup_valid,
  output logic             lookup_ready,
  input  logic [SYM_W-1:0] lookup_sym,
  output logic             lookup_rsp_valid,
  input  logic             lookup_rsp_ready,
  output logic [SYM_W-1:0] lookup_rsp_sym,
  output logic [SYM_W-1:0] lookup_rsp_inv,

  // Table state
  output logic tables_valid,
  output logic tables_gf256,
  output logic tables_primitive
);

  localparam int TABLE_DEPTH = 1 << SYM_W;

  localparam logic [SYM_W-1:0] ONE = SYM_W'(1'b1);
  localparam logic [SYM_W-1:0] ORDER_GF256 = SYM_W'(TABLE_DEPTH - 1);
  localparam logic [SYM_W-1:0] ORDER_GF64 = SYM_W'((1 << GF64_DEGREE) - 1);

  // ---------------------------------------------------------------------------
  // Multiply-by-x walk
  // ---------------------------------------------------------------------------
  logic             building_q;
  logic [SYM_W-1:1] poly_q;
  logic             degree_ok_q;
  logic             early_q;
  logic [SYM_W-1:0] step_q;
  logic [SYM_W-1:0] power_q;

  logic [SYM_W-1:0] order;
  logic             step_last;
  logic [SYM_W-1:0] power_next;
  logic             degree_ok;
  logic             build_fire;
  logic             lookup_busy;

  assign order     = tables_gf256 ? ORDER_GF256 : ORDER_GF64;
  assign step_last = step_q == order - ONE;

  // The x^0 term of a valid polynomial is 1, so it is not stored.
  assign power_next = spb_gf_times_x(power_q, tables_gf256, {poly_q, 1'b1});

  assign degree_ok = build_gf256 ? (build_poly[8] && build_poly[0])
                                 : (build_poly[8:7] == 2'b00 && build_poly[6] && build_poly[0]);

  assign build_ready = !building_q && !lookup_busy;
  assign build_fire  = build_valid && build_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      building_q       <= 1'b0;
      tables_valid     <= 1'b0;
      tables_gf256     <= 1'b0;
      tables_primitive <= 1'b0;
      early_q          <= 1'b0;
      step_q           <= '0;
    end else if (build_fire) begin
      building_q   <= 1'b1;
      tables_valid <= 1'b0;
      tables_gf256 <= build_gf256;
      early_q      <= 1'b0;
      step_q       <= '0;
    end else if (building_q) begin
      step_q <= step_q + ONE;
      if (!step_last && power_next == ONE) begin
        early_q <= 1'b1;
      end
      if (step_last) begin
        building_q       <= 1'b0;
        tables_valid     <= 1'b1;
        tables_primitive <= degree_ok_q && !early_q && power_next == ONE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (build_fire) begin
      poly_q      <= build_poly[SYM_W-1:1];
      degree_ok_q <= degree_ok;
      power_q     <= ONE;
    end else if (building_q) begin
      power_q <= power_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup pipeline
  // ---------------------------------------------------------------------------
  // RAM read data is valid only in the cycle after the read, so each table's
  // output is caught in a register then and taken from it while the pipeline
  // stalls.
  logic             lookup_advance;
  logic             lookup_fire;
  logic             antilog_read;
  logic             read_valid_q1;
  logic [SYM_W-1:0] read_sym_q1;
  logic             read_valid_q2;
  logic [SYM_W-1:0] read_sym_q2;
  logic [SYM_W-1:0] log_rdata;
  logic [SYM_W-1:0] antilog_rdata;
  logic             log_fresh_q;
  logic             antilog_fresh_q;
  logic [SYM_W-1:0] log_held_q;
  logic [SYM_W-1:0] antilog_held_q;
  logic [SYM_W-1:0] log_value;
  logic [SYM_W-1:0] antilog_value;
  logic [SYM_W-1:0] antilog_index;

  assign lookup_advance = !lookup_rsp_valid || lookup_rsp_ready;
  assign lookup_ready   = tables_valid && lookup_advance;
  assign lookup_fire    = lookup_valid && lookup_ready;
  assign antilog_read   = lookup_advance && read_valid_q1;
  assign lookup_busy    = read_valid_q1 || read_valid_q2;
  assign log_value      = log_fresh_q ? log_rdata : log_held_q;
  assign antilog_value  = antilog_fresh_q ? antilog_rdata : antilog_held_q;
  assign antilog_index  = (log_value == '0) ? '0 : order - log_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q1    <= 1'b0;
      read_valid_q2    <= 1'b0;
      lookup_rsp_valid <= 1'b0;
    end else if (lookup_advance) begin
      read_valid_q1    <= lookup_fire;
      read_valid_q2    <= read_valid_q1;
      lookup_rsp_valid <= read_valid_q2;
    end
  end

  // Read data capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_fresh_q     <= 1'b0;
      antilog_fresh_q <= 1'b0;
    end else begin
      log_fresh_q     <= lookup_fire;
      antilog_fresh_q <= antilog_read;
    end
  end

  always_ff @(posedge clk) begin
    if (log_fresh_q) begin
      log_held_q <= log_rdata;
    end
    if (antilog_fresh_q) begin
      antilog_held_q <= antilog_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_advance) begin
      read_sym_q1 <= lookup_sym;
      read_sym_q2 <= read_sym_q1;
      if (read_valid_q2) begin
        lookup_rsp_sym <= read_sym_q2;
        lookup_rsp_inv <= (read_sym_q2 == '0) ? '0 : antilog_value;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  spb_ram #(
    .DEPTH(TABLE_DEPTH),
    .WIDTH(SYM_W)
  ) u_log_ram (
    .clk  (clk),
    .req  (building_q || lookup_fire),
    .we   (building_q),
    .addr (building_q ? power_q : lookup_sym),
    .wdata(step_q),
    .rdata(log_rdata)
  );

  spb_ram #(
    .DEPTH(TABLE_DEPTH),
    .WIDTH(SYM_W)
  ) u_antilog_ram (
    .clk  (clk),
    .req  (building_q || antilog_read),
    .we   (building_q),
    .addr (building_q ? step_q : antilog_index),
    .wdata(power_q),
    .rdata(antilog_rdata)
  );

endmodule
