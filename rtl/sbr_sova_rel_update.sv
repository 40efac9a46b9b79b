// One path memory entry of one state: minimum over the four predecessors
module sbr_sova_rel_update
  import sbr_pkg::*;
  import sbr_sova_pkg::*;
(
    input  rel_vec_t [MAX_BRANCHES-1:0] i_pred_rel,
    input  rel_vec_t                    i_delta,
    output rel_vec_t                    o_rel
);

  for (genvar mu = 0; mu < NUM_SYMBOLS; mu++) begin : g_symbol
    rel_t [MAX_BRANCHES-1:0] term;

    for (genvar m = 0; m < MAX_BRANCHES; m++) begin : g_term
      assign term[m] = rel_sat_add(i_pred_rel[m][mu], i_delta[m]);
    end

    assign o_rel[mu] = rel_min(rel_min(term[0], term[1]), rel_min(term[2], term[3]));
  end

endmodule
