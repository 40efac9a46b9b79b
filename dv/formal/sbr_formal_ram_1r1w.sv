// Store with free read data, for proofs that do not depend on the LLR values
module sbr_ram_1r1w #(
    parameter int WIDTH     = 32,
    parameter int DEPTH     = 256,
    parameter bit MACRO_ANY = 1'b0,
    parameter int ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  (* anyseq *) logic [WIDTH-1:0] data;

  assign o_rdata = data;

endmodule
