// Behavioral model of an ASAP7 one-port fakeram macro
module sbr_macro_sp_model #(
    parameter int BITS       = 32,
    parameter int WORD_DEPTH = 256,
    parameter int ADDR_WIDTH = $clog2(WORD_DEPTH)
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [      BITS-1:0] wd_in,
    output logic [      BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORD_DEPTH];

  // The output holds between reads, and a write leaves it unchanged.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule
