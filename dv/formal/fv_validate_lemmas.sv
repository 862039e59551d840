// =============================================================================
// fv_validate_lemmas.sv : validator lemmas for induction
// =============================================================================

// Word counters stay within the edge words of a header that passed, and the
// state register holds a named state.
module fv_validate_lemmas
  import spb_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    state_named,
  input  logic                    past_header,
  input  logic                    table_pass,
  input  logic                    linking,
  input  logic                    count_bad_q,
  input  logic [EDGE_CNT_W-1:0]   last_edge_q,
  input  logic [ETAB_AW-1:0]      read_word_q,
  input  logic [ETAB_AW-1:0]      link_word_q
);

  localparam int LANE_W = $clog2(EDGES_PER_WORD);

  logic [ETAB_AW-1:0] last_word;

  assign last_word = last_edge_q[EDGE_CNT_W-1:LANE_W];

  fv_state_named: assert property (@(posedge clk) !rst_n || state_named);

  fv_edges_checked: assert property (@(posedge clk)
    !rst_n || !past_header || count_bad_q || last_edge_q < EDGE_CNT_W'(unsigned'(E_MAX)));

  fv_edges_passed: assert property (@(posedge clk) !rst_n || !table_pass || !count_bad_q);

  fv_read_word: assert property (@(posedge clk) !rst_n || !past_header || read_word_q <= last_word);

  fv_link_word: assert property (@(posedge clk) !rst_n || !linking || link_word_q <= last_word);

endmodule

bind spb_prof_validate fv_validate_lemmas u_validate_lemmas (
  .clk        (clk),
  .rst_n      (rst_n),
  .state_named(state_q <= V_DONE),
  .past_header(state_q != V_IDLE && state_q != V_HEADER),
  .table_pass (state_q != V_IDLE && state_q != V_HEADER && state_q != V_POLY && state_q != V_DONE),
  .linking    (state_q >= V_LINK_READ && state_q <= V_LINK_WRITE),
  .count_bad_q(count_bad_q),
  .last_edge_q(last_edge_q),
  .read_word_q(read_word_q),
  .link_word_q(link_word_q)
);
