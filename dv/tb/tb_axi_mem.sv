// AXI4 memory for the neighbor reads and capture writes. Reads are answered
// in order, one beat at a time, each beat after its own drawn latency.
module tb_axi_mem
  import sbr_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic [    AXI_ID_W-1:0] i_awid,
    input  logic [  AXI_ADDR_W-1:0] i_awaddr,
    input  logic [             7:0] i_awlen,
    input  logic [             2:0] i_awsize,
    input  logic [             1:0] i_awburst,
    input  logic                    i_awvalid,
    output logic                    o_awready,
    input  logic [  AXI_DATA_W-1:0] i_wdata,
    input  logic [AXI_DATA_W/8-1:0] i_wstrb,
    input  logic                    i_wlast,
    input  logic                    i_wvalid,
    output logic                    o_wready,
    output logic [    AXI_ID_W-1:0] o_bid,
    output logic [             1:0] o_bresp,
    output logic                    o_bvalid,
    input  logic                    i_bready,
    input  logic [    AXI_ID_W-1:0] i_arid,
    input  logic [  AXI_ADDR_W-1:0] i_araddr,
    input  logic [             7:0] i_arlen,
    input  logic [             2:0] i_arsize,
    input  logic [             1:0] i_arburst,
    input  logic                    i_arvalid,
    output logic                    o_arready,
    output logic [    AXI_ID_W-1:0] o_rid,
    output logic [  AXI_DATA_W-1:0] o_rdata,
    output logic [             1:0] o_rresp,
    output logic                    o_rlast,
    output logic                    o_rvalid,
    input  logic                    i_rready
);

  localparam int BYTES = AXI_DATA_W / 8;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int                    len;
  } burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    longint              due_cycle;
  } response_t;

  // Memory and knobs set by the test
  logic [7:0] memory[longint];
  int latency_min = 4;
  int latency_max = 4;
  bit error_beats[int];
  bit error_responses[int];
  int ready_percent = 100;
  int write_ready_percent = 100;
  longint ar_hold_until = 0;
  longint aw_hold_until = 0;
  longint w_hold_until = 0;
  int response_delay = 1;
  int errors = 0;

  burst_t reads[$];
  burst_t writes[$];
  response_t responses[$];
  int read_beat = 0;
  int write_beat = 0;
  int beats_returned = 0;
  int responses_queued = 0;
  longint cycle = 0;
  longint due = 0;
  bit due_set = 1'b0;
  int unsigned seed = 32'h1234_5678;

  function automatic int unsigned draw(int unsigned range);
    seed = seed * 32'd1664525 + 32'd1013904223;
    return (range == 0) ? 0 : (seed >> 8) % range;
  endfunction

  function automatic void write_byte(longint addr, logic [7:0] value);
    memory[addr] = value;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_word(longint addr);
    logic [AXI_DATA_W-1:0] word;
    for (int i = 0; i < BYTES; i++) begin
      longint byte_addr = addr + longint'(i);
      word[8*i+:8] = memory.exists(byte_addr) ? memory[byte_addr] : 8'h00;
    end
    return word;
  endfunction

  // The write channels' own random READY draws only when it is set, so that
  // runs without it keep their read timing
  function automatic bit write_ready();
    return write_ready_percent >= 100 || draw(100) < write_ready_percent;
  endfunction

  // A burst must stay inside its 4 KB page
  function automatic bit crosses_page(logic [AXI_ADDR_W-1:0] addr, logic [7:0] len);
    longint first = longint'(addr);
    longint last = first + (longint'(len) + 1) * BYTES - 1;
    return (first >> 12) != (last >> 12);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads.delete();
      writes.delete();
      responses.delete();
      read_beat  <= 0;
      write_beat <= 0;
      due_set    <= 1'b0;
      o_arready  <= 1'b0;
      o_awready  <= 1'b0;
      o_wready   <= 1'b0;
      o_rvalid   <= 1'b0;
      o_bvalid   <= 1'b0;
      o_rid      <= '0;
      o_rdata    <= '0;
      o_rresp    <= '0;
      o_rlast    <= 1'b0;
      o_bid      <= '0;
      o_bresp    <= '0;
    end else begin
      // Address channels
      if (i_arvalid && o_arready) begin
        burst_t burst;
        burst.id   = i_arid;
        burst.addr = i_araddr;
        burst.len  = int'(i_arlen);
        if (crosses_page(i_araddr, i_arlen)) begin
          $error("AXI read burst at %h len %0d crosses a 4 KB page", i_araddr, i_arlen);
          errors++;
        end
        if (i_arsize != 3'($clog2(BYTES)) || i_arburst != AXI_BURST_INCR) begin
          $error("AXI read burst size %0d burst %0d", i_arsize, i_arburst);
          errors++;
        end
        reads.push_back(burst);
      end
      if (i_awvalid && o_awready) begin
        burst_t burst;
        burst.id   = i_awid;
        burst.addr = i_awaddr;
        burst.len  = int'(i_awlen);
        if (crosses_page(i_awaddr, i_awlen)) begin
          $error("AXI write burst at %h len %0d crosses a 4 KB page", i_awaddr, i_awlen);
          errors++;
        end
        writes.push_back(burst);
      end
      o_arready <= draw(100) < ready_percent && cycle + 1 >= ar_hold_until;
      o_awready <= draw(100) < ready_percent && write_ready() && cycle + 1 >= aw_hold_until;

      // Write data and response
      if (i_wvalid && o_wready) begin
        if (writes.size() == 0) begin
          $error("AXI write data before its address");
          errors++;
        end else begin
          longint base;
          base = longint'(writes[0].addr) + longint'(write_beat) * BYTES;
          for (int i = 0; i < BYTES; i++) if (i_wstrb[i]) write_byte(base + i, i_wdata[8*i+:8]);
          if (i_wlast != (write_beat == writes[0].len)) begin
            $error("AXI WLAST %0d at beat %0d of %0d", i_wlast, write_beat, writes[0].len + 1);
            errors++;
          end
          if (write_beat == writes[0].len) begin
            response_t response;
            response.id = writes[0].id;
            response.resp = error_responses.exists(responses_queued) ? AXI_RESP_SLVERR :
                AXI_RESP_OKAY;
            response.due_cycle = cycle + longint'(response_delay);
            responses.push_back(response);
            responses_queued++;
            void'(writes.pop_front());
            write_beat <= 0;
          end else begin
            write_beat <= write_beat + 1;
          end
        end
      end

      // Responses in burst order, response_delay cycles after the last W beat
      if (!o_bvalid || i_bready) begin
        if (responses.size() > 0 && cycle + 1 >= responses[0].due_cycle) begin
          o_bid    <= responses[0].id;
          o_bresp  <= responses[0].resp;
          o_bvalid <= 1'b1;
          void'(responses.pop_front());
        end else begin
          o_bvalid <= 1'b0;
        end
      end
      if (writes.size() > 0) begin
        o_wready <= draw(100) < ready_percent && write_ready() && cycle + 1 >= w_hold_until;
      end else begin
        o_wready <= 1'b0;
      end

      // Read data, one beat in flight
      if (o_rvalid && i_rready) begin
        o_rvalid <= 1'b0;
        beats_returned++;
        due_set <= 1'b0;
        if (o_rlast) begin
          void'(reads.pop_front());
          read_beat <= 0;
        end else begin
          read_beat <= read_beat + 1;
        end
      end else if (!o_rvalid && reads.size() > 0) begin
        if (!due_set) begin
          due <= cycle + longint'(latency_min) + longint'(draw(32'(latency_max - latency_min + 1)));
          due_set <= 1'b1;
        end else if (cycle >= due) begin
          longint addr;
          addr = longint'(reads[0].addr) + longint'(read_beat) * BYTES;
          o_rvalid <= 1'b1;
          o_rid    <= reads[0].id;
          o_rdata  <= read_word(addr);
          o_rresp  <= error_beats.exists(beats_returned) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          o_rlast  <= read_beat == reads[0].len;
        end
      end
    end
  end

  always @(posedge i_clk) cycle <= cycle + 1;

endmodule
