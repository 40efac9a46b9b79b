// One path memory entry of one state: minimum over the four predecessors.
// Every vector is held relative to its own symbol, so slot k of the new entry
// reads slot (k ^ offset) of a predecessor, with offset the XOR of the two own
// symbols, and reads the predecessor's zero own entry when that is slot 0.
module sbr_sova_rel_update
  import sbr_pkg::*;
  import sbr_sova_pkg::*;
(
    input  entry_t     [MAX_BRANCHES-1:0] i_pred,
    input  symbol_t                       i_symbol,
    input  rel_vec_t                      i_delta,
    output other_rel_t                    o_rel
);

  // An AND-OR select on the decoded offset maps smaller than an indexed part
  // select, because the zero own entry drops out of the OR.
  function automatic rel_t moved_rel(input other_rel_t rel, input symbol_t offset,
                                     input symbol_t slot);
    rel_t moved;
    moved = '0;
    for (int source = 1; source < NUM_SYMBOLS; source++) begin
      if ((slot ^ symbol_t'(source)) == offset) moved |= rel[source];
    end
    return moved;
  endfunction

  rel_sum_t [MAX_BRANCHES-1:0][NUM_SYMBOLS-1:1] term;

  for (genvar m = 0; m < MAX_BRANCHES; m++) begin : g_pred
    symbol_t offset;

    assign offset = i_symbol ^ i_pred[m].symbol;

    for (genvar k = 1; k < NUM_SYMBOLS; k++) begin : g_slot
      assign term[m][k] = {1'b0, moved_rel(
          i_pred[m].rel, offset, symbol_t'(k)
      )} + {1'b0, i_delta[m]};
    end
  end

  // Saturation commutes with the minimum, so it is applied once at the end
  for (genvar k = 1; k < NUM_SYMBOLS; k++) begin : g_slot
    rel_sum_t low;
    rel_sum_t high;

    assign low      = rel_sum_min(term[0][k], term[1][k]);
    assign high     = rel_sum_min(term[2][k], term[3][k]);
    assign o_rel[k] = rel_sat(rel_sum_min(low, high));
  end

  // Checks
`ifndef SYNTHESIS
  // The unit has no clock, so the check is a deferred immediate assertion. The
  // survivor has a zero difference and the new entry's own symbol, and no new
  // reliability may rise above the survivor's in the same slot.
  logic not_raised;

  always_comb begin
    not_raised = 1'b1;
    for (int m = 0; m < MAX_BRANCHES; m++) begin
      if (i_delta[m] == '0 && i_pred[m].symbol == i_symbol) begin
        for (int k = 1; k < NUM_SYMBOLS; k++) begin
          if (o_rel[k] > i_pred[m].rel[k]) not_raised = 1'b0;
        end
      end
    end
  end

  always_comb begin
    a_survivor_not_raised :
    assert final (not_raised)
    else $error("sbr_sova_rel_update: a reliability rose above the survivor's");
  end
`endif

endmodule
