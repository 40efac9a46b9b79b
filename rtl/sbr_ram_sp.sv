// Single-port RAM, no write mask, read data one cycle after the enable
module sbr_ram_sp #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef SYNTHESIS
  localparam bit USE_MACRO = WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Macro choice
  // Candidate one-port ASAP7 macros with their depth, width and area in
  // hundredths of a square micron. The cheapest tiling by area wins.
  localparam int NUM_MACROS = 9;
  localparam int MACRO_DEPTH[NUM_MACROS] = '{64, 64, 64, 128, 256, 256, 2048, 64, 256};
  localparam int MACRO_WIDTH[NUM_MACROS] = '{21, 25, 28, 64, 32, 34, 39, 256, 256};
  localparam int MACRO_AREA[NUM_MACROS] = '{
      6171,
      7866,
      8778,
      36115,
      35112,
      37506,
      338698,
      155610,
      279300
  };

  function automatic int tiling_area(input int tile_depth, input int tile_width, input int area);
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width) * area;
  endfunction

  function automatic int best_macro();
    int best;
    int best_area;
    int area;
    best      = 0;
    best_area = tiling_area(MACRO_DEPTH[0], MACRO_WIDTH[0], MACRO_AREA[0]);
    for (int index = 1; index < NUM_MACROS; index++) begin
      area = tiling_area(MACRO_DEPTH[index], MACRO_WIDTH[index], MACRO_AREA[index]);
      if (area < best_area) begin
        best      = index;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int MACRO = best_macro();

  if (!USE_MACRO) begin : g_array

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem[i_addr] <= i_wdata;
        else rdata_r <= mem[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro

    localparam int TILE_DEPTH = MACRO_DEPTH[MACRO];
    localparam int TILE_WIDTH = MACRO_WIDTH[MACRO];
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*TILE_WIDTH-1:0] wdata_wide;
    logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] rdata_row;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_r;
    logic [TILE_ADDR_W-1:0] tile_addr;

    assign wdata_wide = {{(COLS * TILE_WIDTH - WIDTH) {1'b0}}, i_wdata};
    assign tile_addr  = TILE_ADDR_W'(i_addr);

    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(i_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    // Remember the row of a read for the output mux
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) row_r <= row;
    end

    assign o_rdata = WIDTH'(rdata_row[row_r]);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam logic [ROW_W-1:0] ROW = ROW_W'(r);
      logic enable;
      assign enable = i_en && (row == ROW);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_WIDTH-1:0] wdata;
        logic [TILE_WIDTH-1:0] rdata;
        assign wdata                                  = wdata_wide[c*TILE_WIDTH+:TILE_WIDTH];
        assign rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH] = rdata;

        case (MACRO)
          0: begin : g_64x21
            fakeram7_64x21 u_ram (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_ram (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_ram (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          3: begin : g_128x64
            fakeram7_128x64 u_ram (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          4: begin : g_256x32
            fakeram7_256x32 u_ram (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          5: begin : g_256x34
            fakeram7_256x34 u_ram (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          6: begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          7: begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          default:
          begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
        endcase
      end
    end

  end

  // Checks
`ifndef SYNTHESIS
  // The unit's enable and address registers are random until its reset has
  // been clocked in, so the range check skips the first edge after power-up.
  logic checks_armed;

  initial checks_armed = 1'b0;

  always @(posedge i_clk) checks_armed <= 1'b1;

  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!checks_armed) i_en |-> int'(i_addr) < DEPTH)
  else $error("sbr_ram_sp: address %0d past depth %0d", i_addr, DEPTH);
`endif

endmodule
