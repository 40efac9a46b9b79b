// Variance weight of one track as a scale near 256 sqrt(8192 / V), two stages
module sbr_bmu_weight
  import sbr_pkg::*;
  import sbr_bmu_pkg::*;
(
    input  logic               i_clk,
    input  logic [  VAR_W-1:0] i_variance,
    output logic [SCALE_W-1:0] o_scale
);

  localparam int EXP_W = $clog2(VAR_W);
  localparam int HALF_W = EXP_W - 1;
  localparam int ENTRIES = (1 << SCALE_INDEX_W) - SCALE_INDEX_LOW;

  typedef logic [SCALE_ENTRY_W-1:0] entry_t;

  // round(2^15 / sqrt(index + 1/2)) is the largest t with (2t - 1)^2 (2 index + 1) <= 2^33.
  function automatic entry_t scale_entry(input int index);
    longint low;
    longint high;
    longint middle;
    low  = 0;
    high = 1 << SCALE_ENTRY_W;
    while (low < high) begin
      middle = (low + high + 1) / 2;
      if ((2 * middle - 1) * (2 * middle - 1) * longint'(2 * index + 1) <= (longint'(1) << 33)) begin
        low = middle;
      end else begin
        high = middle - 1;
      end
    end
    return entry_t'(low);
  endfunction

  function automatic entry_t [ENTRIES-1:0] scale_table();
    entry_t [ENTRIES-1:0] values;
    for (int index = 0; index < ENTRIES; index++) begin
      values[index] = scale_entry(index + SCALE_INDEX_LOW);
    end
    return values;
  endfunction

  localparam entry_t [ENTRIES-1:0] SCALE_TABLE = scale_table();

  // Exponent k = floor(n / 2) of the leading one n, and the index j
  logic [HALF_W-1:0] half_nxt;
  logic [SCALE_INDEX_W-1:0] index_nxt;
  logic [HALF_W-1:0] half_r;
  logic [SCALE_INDEX_W-1:0] index_r;

  always_comb begin
    logic [VAR_W-1:0] value;
    value = (i_variance < unsigned'(VAR_W'(VAR_FLOOR))) ? unsigned'(VAR_W'(VAR_FLOOR)) : i_variance;
    half_nxt = '0;
    for (int pair = 0; pair < VAR_W / 2; pair++) begin
      if (value[2*pair+:2] != '0) half_nxt = unsigned'(HALF_W'(pair));
    end
    index_nxt = SCALE_INDEX_W'(value >> ({half_nxt, 1'b0} - EXP_W'(5)));
  end

  always_ff @(posedge i_clk) begin
    half_r  <= half_nxt;
    index_r <= index_nxt;
  end

  // Table and rounding shift
  logic [SCALE_ENTRY_W:0] rounded;

  always_comb begin
    entry_t entry;
    entry   = SCALE_TABLE[index_r-SCALE_INDEX_W'(SCALE_INDEX_LOW)];
    rounded = {1'b0, entry} + ((SCALE_ENTRY_W + 1)'(1) << (half_r - HALF_W'(3)));
  end

  always_ff @(posedge i_clk) o_scale <= SCALE_W'(rounded >> (half_r - HALF_W'(2)));

  // Checks
`ifndef SYNTHESIS
  // The stages hold undefined values until two edges have passed. S / 256 is
  // within 1 % of sqrt(8192 / V), so S^2 V is checked to within 2.5 % of
  // 2^29, and V at or below the floor gives exactly 510.
  localparam longint TARGET = longint'(1) << 29;
  localparam logic [SCALE_W-1:0] FLOOR_SCALE = SCALE_W'(510);

  logic [1:0] checks_armed;
  logic [1:0][VAR_W-1:0] variance_r;
  longint clamped;
  longint scale_error;

  initial checks_armed = '0;

  always @(posedge i_clk) checks_armed <= {checks_armed[0], 1'b1};

  // Variance of the scale at the output
  always @(posedge i_clk) variance_r <= {variance_r[0], i_variance};

  assign clamped = (variance_r[1] < unsigned'(VAR_W'(VAR_FLOOR))) ? longint'(VAR_FLOOR)
                                                       : longint'(variance_r[1]);
  assign scale_error = longint'(o_scale) * longint'(o_scale) * clamped - TARGET;

  a_scale_accuracy :
  assert property (@(posedge i_clk) disable iff (!checks_armed[1])
    scale_error <= TARGET / 40 && scale_error >= -(TARGET / 40))
  else $error("sbr_bmu_weight: scale %0d for variance %0d", o_scale, variance_r[1]);

  a_scale_floor :
  assert property (@(posedge i_clk) disable iff (!checks_armed[1])
    variance_r[1] <= unsigned'(VAR_W'(VAR_FLOOR)) |-> o_scale == FLOOR_SCALE)
  else $error("sbr_bmu_weight: scale %0d at the floor", o_scale);
`endif

endmodule
