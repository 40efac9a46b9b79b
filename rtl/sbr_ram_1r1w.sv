// Two-port RAM, one read and one write port, read data one cycle after the enable
module sbr_ram_1r1w #(
    parameter int WIDTH     = 32,
    parameter int DEPTH     = 256,
    // Read in synthesis only
    /* verilator lint_off UNUSEDPARAM */
    parameter bit MACRO_ANY = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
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

  // MACRO_ANY puts an array of any size into a macro, for arrays that are
  // small but replicated many times.
`ifdef SYNTHESIS
  localparam bit USE_MACRO = MACRO_ANY || WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Macro choice
  // Candidate ASAP7 register files with their depth, width and area in
  // hundredths of a square micron. The cheapest tiling by area wins.
  localparam int NUM_MACROS = 3;
  localparam int MACRO_DEPTH[NUM_MACROS] = '{32, 64, 128};
  localparam int MACRO_WIDTH[NUM_MACROS] = '{46, 64, 64};
  localparam int MACRO_AREA[NUM_MACROS] = '{10214, 23408, 28090};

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
      if (i_we) mem[i_waddr] <= i_wdata;
      if (i_re) rdata_r <= mem[i_raddr];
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
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_r;
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [TILE_ADDR_W-1:0] tile_raddr;

    assign wdata_wide = {{(COLS * TILE_WIDTH - WIDTH) {1'b0}}, i_wdata};
    assign tile_waddr = TILE_ADDR_W'(i_waddr);
    assign tile_raddr = TILE_ADDR_W'(i_raddr);

    if (ROWS > 1) begin : g_rows
      assign write_row = ROW_W'(i_waddr >> TILE_ADDR_W);
      assign read_row  = ROW_W'(i_raddr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // Remember the row of a read for the output mux
    always_ff @(posedge i_clk) begin
      if (i_re) read_row_r <= read_row;
    end

    assign o_rdata = WIDTH'(rdata_row[read_row_r]);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam logic [ROW_W-1:0] ROW = ROW_W'(r);
      logic write_enable;
      logic read_enable;
      assign write_enable = i_we && (write_row == ROW);
      assign read_enable  = i_re && (read_row == ROW);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_WIDTH-1:0] wdata;
        logic [TILE_WIDTH-1:0] rdata;
        assign wdata                                  = wdata_wide[c*TILE_WIDTH+:TILE_WIDTH];
        assign rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH] = rdata;

        case (MACRO)
          0: begin : g_32x46
            fakeregfile_32x46 u_ram (
                .wclk     (i_clk),
                .wen_in   (write_enable),
                .waddr_in (tile_waddr),
                .wdata_in (wdata),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (i_clk),
                .ren_in   (read_enable),
                .raddr_in (tile_raddr),
                .rdata_out(rdata)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_ram (
                .wclk     (i_clk),
                .wen_in   (write_enable),
                .waddr_in (tile_waddr),
                .wdata_in (wdata),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (i_clk),
                .ren_in   (read_enable),
                .raddr_in (tile_raddr),
                .rdata_out(rdata)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_ram (
                .wclk     (i_clk),
                .wen_in   (write_enable),
                .waddr_in (tile_waddr),
                .wdata_in (wdata),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (i_clk),
                .ren_in   (read_enable),
                .raddr_in (tile_raddr),
                .rdata_out(rdata)
            );
          end
        endcase
      end
    end

  end

  // Checks
`ifndef SYNTHESIS
  // The unit's enable and address registers are random until its reset has
  // been clocked in, so the range checks skip the first edge after power-up.
  logic checks_armed;

  initial checks_armed = 1'b0;

  always @(posedge i_clk) checks_armed <= 1'b1;

  a_waddr_range :
  assert property (@(posedge i_clk) disable iff (!checks_armed) i_we |-> int'(i_waddr) < DEPTH)
  else $error("sbr_ram_1r1w: write address %0d past depth %0d", i_waddr, DEPTH);

  a_raddr_range :
  assert property (@(posedge i_clk) disable iff (!checks_armed) i_re |-> int'(i_raddr) < DEPTH)
  else $error("sbr_ram_1r1w: read address %0d past depth %0d", i_raddr, DEPTH);
`endif

endmodule
