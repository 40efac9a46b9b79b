// Unit testbench of the RAM wrappers: random traffic against a reference array
module sbr_ram_tb;

  parameter int WIDTH = 34;
  parameter int DEPTH = 1152;

  localparam int ADDR_W = $clog2(DEPTH);

  logic clk = 1'b0;
  always #5 clk = !clk;

  int errors = 0;
  int reads = 0;
  int unsigned seed = 1;

  // One-port wrapper
  logic sp_en = 1'b0;
  logic sp_we = 1'b0;
  logic [ADDR_W-1:0] sp_addr = '0;
  logic [WIDTH-1:0] sp_wdata = '0;
  logic [WIDTH-1:0] sp_rdata;

  sbr_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_sp (
      .i_clk  (clk),
      .i_en   (sp_en),
      .i_we   (sp_we),
      .i_addr (sp_addr),
      .i_wdata(sp_wdata),
      .o_rdata(sp_rdata)
  );

  // Two-port wrapper
  logic rf_we = 1'b0;
  logic [ADDR_W-1:0] rf_waddr = '0;
  logic [WIDTH-1:0] rf_wdata = '0;
  logic rf_re = 1'b0;
  logic [ADDR_W-1:0] rf_raddr = '0;
  logic [WIDTH-1:0] rf_rdata;

  sbr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_rf (
      .i_clk  (clk),
      .i_we   (rf_we),
      .i_waddr(rf_waddr),
      .i_wdata(rf_wdata),
      .i_re   (rf_re),
      .i_raddr(rf_raddr),
      .o_rdata(rf_rdata)
  );

  logic [WIDTH-1:0] sp_model[DEPTH];
  logic [WIDTH-1:0] rf_model[DEPTH];
  bit sp_known[DEPTH];
  bit rf_known[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [((WIDTH+31)/32)*32-1:0] wide;
    for (int b = 0; b < (WIDTH + 31) / 32; b++) wide[32*b+:32] = $urandom;
    return WIDTH'(wide);
  endfunction

  // Each read is checked in the cycle after its enable
  bit sp_check = 1'b0;
  bit rf_check = 1'b0;
  logic [WIDTH-1:0] sp_want;
  logic [WIDTH-1:0] rf_want;

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int cycle = 0; cycle < 40000; cycle++) begin
      if (sp_check) begin
        reads++;
        if (sp_rdata != sp_want) begin
          errors++;
          $display("TB ERROR: one-port read %h, expected %h", sp_rdata, sp_want);
        end
      end
      if (rf_check) begin
        reads++;
        if (rf_rdata != rf_want) begin
          errors++;
          $display("TB ERROR: two-port read %h, expected %h", rf_rdata, rf_want);
        end
      end
      if (errors > 20) break;

      // Next one-port operation
      sp_en    = $urandom_range(3) != 0;
      sp_we    = $urandom_range(1);
      sp_addr  = ADDR_W'($urandom_range(DEPTH - 1));
      sp_wdata = random_word();
      sp_check = sp_en && !sp_we && sp_known[sp_addr];
      sp_want  = sp_model[sp_addr];
      if (sp_en && sp_we) begin
        sp_model[sp_addr] = sp_wdata;
        sp_known[sp_addr] = 1'b1;
      end

      // Next two-port operation, never reading the address written in the same cycle
      rf_we    = $urandom_range(1);
      rf_waddr = ADDR_W'($urandom_range(DEPTH - 1));
      rf_wdata = random_word();
      rf_re    = $urandom_range(3) != 0;
      rf_raddr = ADDR_W'($urandom_range(DEPTH - 1));
      if (rf_we && rf_raddr == rf_waddr) rf_re = 1'b0;
      rf_check = rf_re && rf_known[rf_raddr];
      rf_want  = rf_model[rf_raddr];
      if (rf_we) begin
        rf_model[rf_waddr] = rf_wdata;
        rf_known[rf_waddr] = 1'b1;
      end
      step();
    end
    $display("TB INFO: %0d reads checked", reads);
    if (errors == 0 && reads > 1000) $display("TB PASS");
    else $display("TB FAIL %0d errors", errors);
    $finish;
  end

endmodule
