// =============================================================================
// spb_check_pkg.sv : functions shared by the bound checkers
// =============================================================================

package spb_check_pkg;

  import spb_pkg::*;

  localparam int Q_SMALL = 64;
  localparam int Q_LARGE = 256;

  function automatic int field_size(logic gf256);
    return gf256 ? Q_LARGE : Q_SMALL;
  endfunction

  function automatic bit nm_ok(logic [NM_W-1:0] nm);
    return int'(nm) >= NM_MIN && int'(nm) <= NM_MAX;
  endfunction

  // Sorted, distinct, below q, compensation no better than the last entry
  function automatic bit msg_ok(spb_msg_t msg, logic [NM_W-1:0] nm, logic gf256);
    int count;
    count = int'(nm);
    if (!nm_ok(nm)) begin
      return 1'b0;
    end
    for (int k = 0; k < NM_MAX; k++) begin
      if (k < count) begin
        if (int'(msg.entry[k].sym) >= field_size(gf256)) begin
          return 1'b0;
        end
        if (k > 0 && msg.entry[k].cost < msg.entry[k-1].cost) begin
          return 1'b0;
        end
        for (int l = k + 1; l < NM_MAX; l++) begin
          if (l < count && msg.entry[k].sym == msg.entry[l].sym) begin
            return 1'b0;
          end
        end
      end
    end
    return msg.comp >= msg.entry[count-1].cost;
  endfunction

  // Symbol listed among the first n_m entries
  function automatic bit msg_lists(spb_entry_t [NM_MAX-1:0] entry, logic [NM_W-1:0] nm, logic [SYM_W-1:0] sym);
    for (int k = 0; k < NM_MAX; k++) begin
      if (k < int'(nm) && entry[k].sym == sym) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

endpackage
