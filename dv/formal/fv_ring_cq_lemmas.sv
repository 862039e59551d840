// =============================================================================
// fv_ring_cq_lemmas.sv : completion queue writer properties
// =============================================================================

// A record write starts only on a running ring, and a record counts as
// written exactly when its write ends without an error and its ring is not
// dropping the responses after a failed write.
module fv_ring_cq_lemmas
  import spb_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     rec_start,
  input  logic [RING_W-1:0]        rec_pick,
  input  logic [NUM_RINGS-1:0]     cq_stopped,
  input  logic                     counted,
  input  logic                     rec_done,
  input  logic                     rec_err,
  input  logic                     rec_written
);

  logic write_ok;

  assign write_ok = counted && rec_done && !rec_err;

  fv_start_running: assert property (@(posedge clk) !rst_n || !rec_start || !cq_stopped[rec_pick]);

  fv_written_ok: assert property (@(posedge clk) !rst_n || rec_written == write_ok);

endmodule

bind spb_ring_cq fv_ring_cq_lemmas u_ring_cq_lemmas (
  .clk        (clk),
  .rst_n      (rst_n),
  .rec_start  (issue),
  .rec_pick   (pick),
  .cq_stopped (cq_stopped),
  .counted    (!rsp_drop),
  .rec_done   (rec_done),
  .rec_err    (rec_err),
  .rec_written(rec_written)
);
