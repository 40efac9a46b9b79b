// APB4 completer rules on the ports of sbr_regs, with the requester held to APB4
module sbr_regs_apb_check
  import sbr_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic [  APB_ADDR_W-1:0] i_paddr,
    input logic                    i_psel,
    input logic                    i_penable,
    input logic                    i_pwrite,
    input logic [  APB_DATA_W-1:0] i_pwdata,
    input logic [APB_DATA_W/8-1:0] i_pstrb,
    input logic [             2:0] i_pprot,
    input logic [  APB_DATA_W-1:0] i_prdata,
    input logic                    i_pready,
    input logic                    i_pslverr
);

  localparam int ZONE_WAIT_LIMIT = 161;
  localparam int WAIT_W = 8;

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // Previous cycle
  logic                    past_rst_n_r;
  logic                    past_psel_r;
  logic                    past_penable_r;
  logic                    past_pready_r;
  logic [  APB_ADDR_W-1:0] past_paddr_r;
  logic                    past_pwrite_r;
  logic [  APB_DATA_W-1:0] past_pwdata_r;
  logic [APB_DATA_W/8-1:0] past_pstrb_r;
  logic [             2:0] past_pprot_r;

  always_ff @(posedge i_clk) begin
    past_rst_n_r   <= i_rst_n;
    past_psel_r    <= i_psel;
    past_penable_r <= i_penable;
    past_pready_r  <= i_pready;
    past_paddr_r   <= i_paddr;
    past_pwrite_r  <= i_pwrite;
    past_pwdata_r  <= i_pwdata;
    past_pstrb_r   <= i_pstrb;
    past_pprot_r   <= i_pprot;
  end

  // Transfer phases
  logic access;
  logic access_first;
  logic complete;
  logic past_setup;
  logic past_waiting;

  assign access       = i_psel && i_penable;
  assign access_first = access && !past_penable_r;
  assign complete     = access && i_pready;
  assign past_setup   = past_rst_n_r && past_psel_r && !past_penable_r;
  assign past_waiting = past_rst_n_r && past_psel_r && past_penable_r && !past_pready_r;

  // Requester
  // A setup cycle is followed by the access phase, which holds its request
  // until PREADY. PENABLE falls after the transfer. PSTRB is 0 on reads.
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (!i_rst_n) assume (!i_psel && !i_penable);
    if (i_penable) assume (i_psel);
    if (i_penable) assume (past_setup || past_waiting);
    if (past_setup || past_waiting) begin
      assume (i_psel && i_penable);
      assume (i_paddr == past_paddr_r && i_pwrite == past_pwrite_r);
      assume (i_pwdata == past_pwdata_r && i_pstrb == past_pstrb_r && i_pprot == past_pprot_r);
    end
    if (!i_pwrite) assume (i_pstrb == '0);
  end

  // Register map
  logic [APB_ADDR_W-1:0] offset;
  logic                  zone;
  logic                  mapped;
  logic                  read_only;
  logic                  conditional;

  assign offset = {i_paddr[APB_ADDR_W-1:2], 2'b00};
  assign zone   = i_paddr >= 16'h2000 && i_paddr <= 16'h3FFF;

  always_comb begin
    mapped      = zone;
    read_only   = 1'b0;
    conditional = 1'b0;
    case (offset)
      16'h0000, 16'h0004, 16'h0008, 16'h000C, 16'h0010, 16'h0014: mapped = 1'b1;
      16'h0024, 16'h0028, 16'h0030, 16'h0054:                     mapped = 1'b1;
      16'h0040, 16'h0044, 16'h0048, 16'h004C:                     mapped = 1'b1;
      16'h00C0, 16'h00C4, 16'h00C8, 16'h00CC:                     mapped = 1'b1;
      16'h00D0, 16'h00D4, 16'h00D8, 16'h00DC:                     mapped = 1'b1;
      16'h0018, 16'h0020, 16'h0034, 16'h0038: begin
        mapped    = 1'b1;
        read_only = 1'b1;
      end
      16'h0080, 16'h0084, 16'h0088, 16'h008C, 16'h0090, 16'h0094: begin
        mapped    = 1'b1;
        read_only = 1'b1;
      end
      16'h0050, 16'h0060, 16'h0098: begin
        mapped      = 1'b1;
        conditional = 1'b1;
      end
      default:                                                    ;
    endcase
  end

  // Wait states of the current transfer
  logic [WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !access || i_pready) wait_r <= '0;
    else if (wait_r != '1) wait_r <= wait_r + 1'b1;
  end

`ifdef SBR_APB_RESET
  // The reset is synchronous, so PREADY is low from the first clock edge
  // with i_rst_n low and in the cycle after its last such edge
  always_comb begin
    if (!init_r && !past_rst_n_r) assert (!i_pready);
  end
`endif

`ifdef SBR_APB_WAIT_STATES
  // PREADY low in the first access cycle, and high in the second outside the
  // zone table
  always_comb begin
    if (i_rst_n && access_first) assert (!i_pready);
    if (i_rst_n && access && !zone && wait_r != '0) assert (i_pready);
  end
`endif

`ifdef SBR_APB_ZONE_WAIT
  // A zone-table access waits at most 161 cycles for a zone load
  always_comb begin
    if (i_rst_n && access) assert (32'(wait_r) <= ZONE_WAIT_LIMIT);
  end
`endif

`ifdef SBR_APB_SLVERR
  // PSLVERR only in the access phase, and by the map: an unmapped address
  // (reading 0) and a write to a read-only register fail, every other read
  // and every other write outside CMD_PUSH, RETRY and STATUS_POP succeed
  always_comb begin
    if (i_rst_n && i_pslverr) assert (access);
    if (i_rst_n && complete) begin
      if (!mapped) assert (i_pslverr);
      if (!mapped && !i_pwrite) assert (i_prdata == '0);
      if (mapped && !i_pwrite) assert (!i_pslverr);
      if (read_only && i_pwrite) assert (i_pslverr);
      if (mapped && !read_only && !conditional && i_pwrite) assert (!i_pslverr);
    end
  end
`endif

endmodule
