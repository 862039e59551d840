// =============================================================================
// spb_out_packet_checker.sv : one output packet per result, in order
// =============================================================================

module spb_out_packet_checker
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                       res_fire,
  input spb_out_hdr_t               header,
  input logic                       has_data,
  input logic                       out_valid,
  input logic                       out_fire,
  input logic                       bits_wanted,
  input logic         [AXIS_DW-1:0] axis_out_tdata,
  input logic                       axis_out_tlast,
  input logic                       axis_out_tvalid,
  input logic                       axis_out_tready,
  input logic                       packet_done
);

  // ---------------------------------------------------------------------------
  // Open result
  // ---------------------------------------------------------------------------
  logic         open_q;
  logic         first_q;
  logic         data_q;
  spb_out_hdr_t expect_q;
  int unsigned  age_q;
  int unsigned  beats_q;
  int unsigned  stalls_q;
  logic         beat;
  logic         stall;

  spb_out_hdr_t sent;

  assign beat  = axis_out_tvalid && axis_out_tready;
  assign sent  = spb_out_hdr_t'(axis_out_tdata);
  assign stall = (axis_out_tvalid && !axis_out_tready) || (bits_wanted && !out_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      first_q  <= 1'b1;
      age_q    <= 0;
      beats_q  <= 0;
      stalls_q <= 0;
    end else begin
      open_q <= res_fire || (open_q && !packet_done);
      if (beat) begin
        first_q <= axis_out_tlast;
      end
      if (res_fire) begin
        age_q    <= 0;
        beats_q  <= 0;
        stalls_q <= 0;
      end else if (open_q) begin
        age_q    <= age_q + 1;
        beats_q  <= beats_q + 32'(out_fire);
        stalls_q <= stalls_q + 32'(stall);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (res_fire) begin
      expect_q <= header;
      data_q   <= has_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Exactly once, in order
  // ---------------------------------------------------------------------------
  a_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) packet_done |-> open_q)
  else $error("output packet ended with no result taken for it");

  a_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) res_fire |-> !open_q || packet_done)
  else $error("result taken while the packet of the previous one is under way");

  a_header_own :
  assert property (@(posedge clk) disable iff (!rst_n)
    axis_out_tvalid && first_q |-> open_q && axis_out_tdata == AXIS_DW'(expect_q)
                                   && axis_out_tlast == !data_q)
  else $error("packet header tag %0h is not the header of its result (tag %0h)", sent.tag, expect_q.tag);

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // Every cycle of an open packet either loads a data beat or waits on the
  // sink or on the information bits, so a packet ends one cycle after its
  // result plus its data beats and stall cycles.
  a_age_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> age_q == beats_q + stalls_q)
  else $error("packet idle for no reason: %0d cycles, %0d beats, %0d stalls", age_q, beats_q, stalls_q);

  // ---------------------------------------------------------------------------
  // Packet end within the bound
  // ---------------------------------------------------------------------------
  // A cycle counts when the sink takes a valid beat or has none offered, and
  // the information bits are offered while a beat of them is owed. The last
  // beat leaves by the counted cycle after the data beats of its result.
  int unsigned need_q;
  int unsigned taken_q;
  int unsigned moved_q;
  logic        offered;

  assign offered = (!axis_out_tvalid || axis_out_tready) && (taken_q >= need_q || out_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_q  <= 0;
      taken_q <= 0;
      moved_q <= 0;
    end else if (res_fire) begin
      need_q  <= has_data ? (int'(header.info_bits) + AXIS_DW - 1) >> $clog2(AXIS_DW) : 0;
      taken_q <= 0;
      moved_q <= 0;
    end else if (open_q) begin
      taken_q <= taken_q + 32'(out_fire);
      moved_q <= moved_q + 32'(offered);
    end
  end

  a_packet_bound :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> moved_q <= need_q)
  else $error("packet open for %0d cycles of a moving sink and source, %0d data beats", moved_q, need_q);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) packet_done && res_fire && !first_q);

  c_header_only :
  cover property (@(posedge clk) disable iff (!rst_n) packet_done && first_q);

endmodule
