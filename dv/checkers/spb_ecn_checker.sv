// =============================================================================
// spb_ecn_checker.sv : check engine handshake and output checks
// =============================================================================

module spb_ecn_checker
  import spb_pkg::*;
#(
  parameter int TAG_BITS = 8
) (
  input logic clk,
  input logic rst_n,

  input logic                           in_valid,
  input logic                           in_ready,
  input logic                           in_ready_ahead,
  input spb_msg_t                       in_a,
  input spb_msg_t                       in_b,
  input spb_engine_cfg_t                in_cfg,
  input logic            [TAG_BITS-1:0] in_tag,

  input logic                    out_valid,
  input logic                    out_ready,
  input spb_msg_t                out_msg,
  input logic     [TAG_BITS-1:0] out_tag
);

  localparam int DEPTH = 8;

  // ---------------------------------------------------------------------------
  // Message invariants
  // ---------------------------------------------------------------------------
  function automatic logic sorted(input spb_entry_t [NM_MAX-1:0] entry, input int nm);
    for (int k = 1; k < NM_MAX; k++) begin
      if (k < nm && entry[k].cost < entry[k-1].cost) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic distinct(input spb_entry_t [NM_MAX-1:0] entry, input int nm);
    for (int i = 0; i < NM_MAX; i++) begin
      for (int j = i + 1; j < NM_MAX; j++) begin
        if (j < nm && entry[i].sym == entry[j].sym) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic in_field(input spb_entry_t [NM_MAX-1:0] entry, input int nm, input logic gf256);
    for (int k = 0; k < NM_MAX; k++) begin
      if (k < nm && !gf256 && entry[k].sym[SYM_W-1-:2] != 2'b00) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic comp_ok(input spb_msg_t msg, input int nm);
    return msg.comp >= msg.entry[nm-1].cost;
  endfunction

  function automatic logic valid_msg(input spb_msg_t msg, input int nm, input logic gf256);
    return sorted(msg.entry, nm) && distinct(msg.entry, nm) && comp_ok(msg, nm) && in_field(msg.entry, nm, gf256) &&
        (msg.entry[0].cost == '0);
  endfunction

  // ---------------------------------------------------------------------------
  // Settings of the steps in flight
  // ---------------------------------------------------------------------------
  spb_engine_cfg_t  cfg_queue [DEPTH];
  logic [2:0]       queue_write_q;
  logic [2:0]       queue_read_q;
  logic [3:0]       queue_count_q;
  int               out_nm;
  logic             out_gf256;
  logic             in_take;
  logic             out_take;

  assign in_take  = in_valid && in_ready;
  assign out_take = out_valid && out_ready;
  assign out_nm    = int'(cfg_queue[queue_read_q].nm);
  assign out_gf256 = cfg_queue[queue_read_q].gf256;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (in_take) begin
        cfg_queue[queue_write_q] <= in_cfg;
        queue_write_q            <= queue_write_q + 3'd1;
      end
      if (out_take) begin
        queue_read_q <= queue_read_q + 3'd1;
      end
      queue_count_q <= queue_count_q + 4'(in_take) - 4'(out_take);
    end
  end

  logic in_cfg_ok;
  logic in_a_ok;
  logic in_b_ok;
  logic out_sorted;
  logic out_distinct;
  logic out_comp;
  logic out_field;

  always_comb begin
    in_cfg_ok    = (int'(in_cfg.nm) >= NM_MIN) && (int'(in_cfg.nm) <= NM_MAX)
                   && (int'(in_cfg.nm) <= int'(in_cfg.budget))
                   && (int'(in_cfg.budget) <= 2 * int'(in_cfg.nm));
    in_a_ok      = valid_msg(in_a, int'(in_cfg.nm), in_cfg.gf256);
    in_b_ok      = valid_msg(in_b, int'(in_cfg.nm), in_cfg.gf256);
    out_sorted   = sorted(out_msg.entry, out_nm);
    out_distinct = distinct(out_msg.entry, out_nm);
    out_comp     = comp_ok(out_msg, out_nm);
    out_field    = in_field(out_msg.entry, out_nm, out_gf256);
  end

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid && $stable(
      in_a
  ) && $stable(
      in_b
  ) && $stable(
      in_cfg
  ) && $stable(
      in_tag
  ))
  else $error("ecn input changed while stalled");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_msg
  ) && $stable(
      out_tag
  ))
  else $error("ecn output changed while stalled");

  // The look-ahead covers ECN_LOAD_AHEAD = 3 cycles.
  a_ready_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_ready_ahead && !in_take ##1 !in_take ##1 !in_take |=> in_ready)
  else $error("ecn not ready three cycles after it announced it");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_take |-> int'(queue_count_q) < DEPTH)
  else $error("ecn holds more steps than expected");

  a_out_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> queue_count_q != '0)
  else $error("ecn output without an accepted step");

  // ---------------------------------------------------------------------------
  // Operands and results
  // ---------------------------------------------------------------------------
  a_in_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_cfg_ok)
  else $error("ecn n_m or budget out of range");

  a_in_operands :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_a_ok && in_b_ok)
  else $error("ecn operand is not a valid message with entry 0 at cost 0");

  a_out_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_sorted)
  else $error("ecn output costs decrease");

  a_out_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_distinct)
  else $error("ecn output repeats a symbol");

  a_out_comp :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_comp)
  else $error("ecn compensation below the last cost");

  a_out_field :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_field)
  else $error("ecn output symbol outside the field");

  a_out_head :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_msg.entry[0].cost == '0)
  else $error("ecn output entry 0 not at cost 0");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_in_gf64 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && !in_cfg.gf256);

  c_in_gf256 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && in_cfg.gf256);

  c_in_nm8 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && in_cfg.nm == NM_W'(8));

  c_in_nm32 :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready && in_cfg.nm == NM_W'(32));

  c_ready_ahead_busy :
  cover property (@(posedge clk) disable iff (!rst_n) in_ready_ahead && !in_ready);

  c_in_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready);

  c_out_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

endmodule
