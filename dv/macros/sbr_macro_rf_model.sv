// Behavioral model of an ASAP7 fakeregfile macro, one read and one write port
module sbr_macro_rf_model #(
    parameter int BITS       = 64,
    parameter int WORD_DEPTH = 128,
    parameter int ADDR_WIDTH = $clog2(WORD_DEPTH)
) (
    input  logic                  wclk,
    input  logic                  wen_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic [      BITS-1:0] wdata_in,
    input  logic [      BITS-1:0] wmask_in,
    input  logic                  rclk,
    input  logic                  ren_in,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    output logic [      BITS-1:0] rdata_out
);

  logic [BITS-1:0] mem[WORD_DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // A read of the address written in the same cycle returns the old word.
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
