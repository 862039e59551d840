// =============================================================================
// eq_frame_state.sv : frame states as the four earlier classes
// =============================================================================

// Read only by the equivalence check of the frame table against its version
// with four frame states (free, live, decoding, done). The staging steps and
// the two unused codes all behave as live.
module eq_frame_state
  import spb_pkg::*;
#(
  parameter type T = logic [2:0]
) (
  input T [NUM_FRAMES-1:0] state_q
);

  (* keep *) logic [NUM_FRAMES-1:0][1:0] state_class;

  always_comb begin
    for (int f = 0; f < NUM_FRAMES; f++) begin
      case (3'(state_q[f]))
        3'd0:    state_class[f] = 2'd0;
        3'd4:    state_class[f] = 2'd2;
        3'd5:    state_class[f] = 2'd3;
        default: state_class[f] = 2'd1;
      endcase
    end
  end

endmodule

bind spb_frame_table eq_frame_state #(
  .T(logic [2:0])
) u_eq_frame_state (
  .state_q(state_q)
);
