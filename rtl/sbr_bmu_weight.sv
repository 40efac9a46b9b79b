// Variance weight from the constant reciprocal table, two pipeline stages
module sbr_bmu_weight
  import sbr_pkg::*;
  import sbr_bmu_pkg::*;
(
    input  logic                i_clk,
    input  logic [   VAR_W-1:0] i_variance,
    output logic [WEIGHT_W-1:0] o_weight
);

  localparam int EXP_W = $clog2(VAR_W);

  // The table is folded to constants at elaboration.
  function automatic logic [RECIP_W-1:0] recip(input int index);
    return RECIP_W'($unsigned((16384 + 64 + index) / (2 * (64 + index))));
  endfunction

  logic [EXP_W-1:0] lead_nxt;
  logic [RECIP_BITS-1:0] index_nxt;
  logic [EXP_W-1:0] lead_r;
  logic [RECIP_BITS-1:0] index_r;

  // Leading one and the six bits below it
  always_comb begin
    logic [VAR_W-1:0] value;
    logic [VAR_W-1:0] normal;
    value    = (i_variance == '0) ? unsigned'(VAR_W'(1)) : i_variance;
    lead_nxt = '0;
    for (int bit_index = 0; bit_index < VAR_W; bit_index++) begin
      if (value[bit_index]) lead_nxt = unsigned'(EXP_W'(bit_index));
    end
    normal    = value << (unsigned'(EXP_W'(VAR_W - 1)) - lead_nxt);
    index_nxt = RECIP_BITS'(normal >> (VAR_W - 1 - RECIP_BITS));
  end

  always_ff @(posedge i_clk) begin
    lead_r  <= lead_nxt;
    index_r <= index_nxt;
  end

  // Table and shift
  logic [RECIP_W-1:0] table_value;
  logic [RECIP_W+WEIGHT_EXP-1:0] shifted;
  logic [WEIGHT_W-1:0] weight_nxt;
  logic [RECIP_W:0] halved;

  always_comb begin
    table_value = '0;
    for (int index = 0; index < RECIP_ENTRIES; index++) begin
      if (index_r == unsigned'(RECIP_BITS'(index))) table_value = recip(index);
    end
    halved  = ({1'b0, table_value} + 1'b1) >> 1;
    shifted = (RECIP_W + WEIGHT_EXP)'(table_value) << (unsigned'(EXP_W'(WEIGHT_EXP)) - lead_r);
    if (lead_r > unsigned'(EXP_W'(WEIGHT_EXP))) weight_nxt = WEIGHT_W'(halved);
    else if (shifted > unsigned'((RECIP_W + WEIGHT_EXP)'((1 << WEIGHT_W) - 1))) weight_nxt = '1;
    else weight_nxt = WEIGHT_W'(shifted);
  end

  always_ff @(posedge i_clk) o_weight <= weight_nxt;

endmodule
