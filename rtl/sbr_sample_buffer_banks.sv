// Bank arbiter and the single-port banks of the sample store
module sbr_sample_buffer_banks
  import sbr_pkg::*;
#(
    parameter int NUM_BANKS = 4,
    parameter int PHYS_W    = $clog2(NUM_SEGMENTS * SEG_WORDS),
    parameter int REQ_W     = $clog2(NUM_REQ)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_clear,
    // Head of the write FIFO, popped when taken
    input  logic                                i_write_valid,
    input  logic      [ PHYS_W-1:0]             i_write_addr,
    input  buf_word_t                           i_write_data,
    input  logic      [ SLOT_W-1:0]             i_write_slot,
    input  logic      [ STEP_W-1:0]             i_write_end,
    output logic                                o_write_pop,
    // Waiting lane requests, cleared when granted
    input  logic      [NUM_REQ-1:0]             i_req_valid,
    input  logic      [NUM_REQ-1:0][PHYS_W-1:0] i_req_addr,
    output logic      [NUM_REQ-1:0]             o_req_grant,
    // Word written, one cycle after the RAM write
    output logic                                o_written_valid,
    output logic      [ SLOT_W-1:0]             o_written_slot,
    output logic      [ STEP_W-1:0]             o_written_step,
    // Read data towards the response FIFOs
    output logic      [NUM_REQ-1:0]             o_resp_valid,
    output buf_word_t [NUM_REQ-1:0]             o_resp_data,
    output logic                                o_busy
);

  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int BANK_DEPTH = NUM_SEGMENTS * SEG_WORDS / NUM_BANKS;
  localparam int BANK_ADDR_W = PHYS_W - BANK_W;
  localparam int WORD_BITS = $bits(buf_word_t);

  // Arbitration stage outputs
  logic      [NUM_BANKS-1:0]                  bank_en_r;
  logic      [NUM_BANKS-1:0]                  bank_we_r;
  logic      [NUM_BANKS-1:0][BANK_ADDR_W-1:0] bank_addr_r;
  logic      [NUM_BANKS-1:0][      REQ_W-1:0] bank_req_r;
  buf_word_t                                  wdata_r;
  logic                                       wr_valid_r;
  logic      [   SLOT_W-1:0]                  wr_slot_r;
  logic      [   STEP_W-1:0]                  wr_end_r;

  // Read data stage
  logic      [NUM_BANKS-1:0]                  rd_valid_r;
  logic      [NUM_BANKS-1:0][      REQ_W-1:0] rd_req_r;
  logic      [NUM_BANKS-1:0][  WORD_BITS-1:0] bank_rdata;

  logic      [  NUM_REQ-1:0]                  resp_valid_r;
  logic      [  NUM_REQ-1:0][     BANK_W-1:0] resp_bank_r;

  logic      [NUM_BANKS-1:0][      REQ_W-1:0] rr_next_r;
  logic      [NUM_BANKS-1:0]                  bank_grant;
  logic      [NUM_BANKS-1:0][      REQ_W-1:0] bank_pick;
  logic      [   BANK_W-1:0]                  write_bank;

  assign write_bank  = BANK_W'(i_write_addr);
  assign o_write_pop = i_write_valid;

  // Round-robin pick per bank, the write takes its bank first
  always_comb begin
    o_req_grant = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic [2*NUM_REQ-1:0] wide;
      logic [  NUM_REQ-1:0] mask;
      bank_grant[bank] = 1'b0;
      bank_pick[bank]  = '0;
      for (int req = 0; req < NUM_REQ; req++) begin
        mask[req] = i_req_valid[req] && (BANK_W'(i_req_addr[req]) == BANK_W'(bank));
      end
      if (i_write_valid && write_bank == BANK_W'(bank)) mask = '0;
      wide = {mask, mask};
      for (int index = 2 * NUM_REQ - 1; index >= 0; index--) begin
        if (wide[index] && index >= 32'(rr_next_r[bank]) && index < 32'(rr_next_r[bank]) + NUM_REQ)
        begin
          bank_grant[bank] = 1'b1;
          bank_pick[bank]  = REQ_W'(index % NUM_REQ);
        end
      end
      if (bank_grant[bank]) o_req_grant[bank_pick[bank]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      bank_en_r  <= '0;
      wr_valid_r <= 1'b0;
      rd_valid_r <= '0;
      rr_next_r  <= '0;
    end else begin
      wr_valid_r <= i_write_valid;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_en_r[bank]  <= bank_grant[bank] || (i_write_valid && write_bank == BANK_W'(bank));
        rd_valid_r[bank] <= bank_en_r[bank] && !bank_we_r[bank];
        if (bank_grant[bank]) begin
          rr_next_r[bank] <= (32'(bank_pick[bank]) == NUM_REQ - 1) ? '0 : bank_pick[bank] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wr_slot_r <= i_write_slot;
    wr_end_r  <= i_write_end;
    if (i_write_valid) wdata_r <= i_write_data;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_we_r[bank] <= i_write_valid && write_bank == BANK_W'(bank);
      bank_addr_r[bank] <= (i_write_valid && write_bank == BANK_W'(bank)) ?
          BANK_ADDR_W'(i_write_addr >> BANK_W) : BANK_ADDR_W'(i_req_addr[bank_pick[bank]] >> BANK_W);
      bank_req_r[bank] <= bank_pick[bank];
      rd_req_r[bank] <= bank_req_r[bank];
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    sbr_ram_sp #(
        .WIDTH(WORD_BITS),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en_r[bank]),
        .i_we   (bank_we_r[bank]),
        .i_addr (bank_addr_r[bank]),
        .i_wdata(wdata_r),
        .o_rdata(bank_rdata[bank])
    );
  end

  // Responses, at most one bank a requester in any cycle. Each requester's
  // bank is decoded a cycle ahead, so a response is one 4:1 pick of the bank
  // outputs rather than a chain over all banks.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      resp_valid_r <= '0;
    end else begin
      for (int req = 0; req < NUM_REQ; req++) begin
        resp_valid_r[req] <= 1'b0;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (bank_en_r[bank] && !bank_we_r[bank] && bank_req_r[bank] == REQ_W'(req)) begin
            resp_valid_r[req] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int req = 0; req < NUM_REQ; req++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_en_r[bank] && !bank_we_r[bank] && bank_req_r[bank] == REQ_W'(req)) begin
          resp_bank_r[req] <= BANK_W'(bank);
        end
      end
    end
  end

  for (genvar req = 0; req < NUM_REQ; req++) begin : g_resp
    assign o_resp_valid[req] = resp_valid_r[req];
    assign o_resp_data[req]  = bank_rdata[resp_bank_r[req]];
  end

  assign o_written_valid = wr_valid_r;
  assign o_written_slot  = wr_slot_r;
  assign o_written_step  = wr_end_r;

  assign o_busy          = (bank_en_r != '0) || (rd_valid_r != '0) || wr_valid_r;

`ifndef SYNTHESIS
  // Checks
  function automatic logic responses_distinct();
    for (int first = 0; first < NUM_BANKS; first++) begin
      for (int second = first + 1; second < NUM_BANKS; second++) begin
        if (rd_valid_r[first] && rd_valid_r[second] && rd_req_r[first] == rd_req_r[second]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) responses_distinct())
  else $error("sbr_sample_buffer_banks: two banks answer one requester in a cycle");

  // The decoded response of a requester must match what the banks read for it
  function automatic logic response_decoded(input int req);
    logic expected;
    expected = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (rd_valid_r[bank] && rd_req_r[bank] == REQ_W'(req)) expected = 1'b1;
    end
    return resp_valid_r[req] == expected && (!expected
        || (rd_valid_r[resp_bank_r[req]] && rd_req_r[resp_bank_r[req]] == REQ_W'(req)));
  endfunction

  for (genvar req = 0; req < NUM_REQ; req++) begin : g_resp_check
    a_resp_decode :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) response_decoded(req))
    else $error("sbr_sample_buffer_banks: response %0d decoded from the wrong bank", req);
  end

  a_write_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_write_valid |-> !bank_grant[write_bank])
  else $error("sbr_sample_buffer_banks: read granted on the bank being written");
`endif

endmodule
