// Decoder stand-in: LLR sink with a programmable TREADY pattern and an
// a-priori source that plays queued beats after a delay
module tb_decoder
  import sbr_pkg::*;
  import tb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_llr_tvalid,
    output logic                  o_llr_tready,
    input  logic                  i_llr_tlast,
    input  logic [LLR_USER_W-1:0] i_llr_tuser,
    output logic                  o_apr_tvalid,
    input  logic                  i_apr_tready,
    output logic [  STREAM_W-1:0] o_apr_tdata,
    output logic                  o_apr_tlast,
    output logic [APR_USER_W-1:0] o_apr_tuser
);

  typedef struct {
    logic [STREAM_W-1:0]   data;
    logic [APR_USER_W-1:0] user;
    logic                  last;
    longint                release_cycle;
  } apr_beat_t;

  // TREADY pattern: random keeps READY_RANDOM percent high, periodic is
  // ready_on cycles high then ready_off low, hold is low for ready_off cycles
  // from the cycle it is set
  ready_mode_e ready_mode = READY_ALWAYS;
  int ready_percent = 100;
  int ready_on = 1;
  int ready_off = 0;
  longint hold_until = 0;
  int apr_gap_percent = 0;
  int apr_period = 1;
  longint apr_next_cycle = 0;

  apr_beat_t apr_queue[$];
  longint cycle = 0;
  longint llr_beats = 0;
  longint llr_packets = 0;
  longint tag_beats[int];
  longint apr_beats = 0;
  int unsigned seed = 32'h2468_ace1;

  function automatic int unsigned draw(int unsigned range);
    seed = seed * 32'd1664525 + 32'd1013904223;
    return (range == 0) ? 0 : (seed >> 8) % range;
  endfunction

  function automatic void set_ready(ready_mode_e mode, int first, int second);
    ready_mode = mode;
    case (mode)
      READY_RANDOM: ready_percent = first;
      READY_PERIODIC: begin
        ready_on  = first;
        ready_off = second;
      end
      READY_HOLD:   hold_until = cycle + longint'(first);
      default:      ;
    endcase
  endfunction

  function automatic void queue_apr(logic [STREAM_W-1:0] data, logic [APR_USER_W-1:0] user,
                                    bit last, longint release_cycle);
    apr_beat_t beat;
    beat.data          = data;
    beat.user          = user;
    beat.last          = last;
    beat.release_cycle = release_cycle;
    apr_queue.push_back(beat);
  endfunction

  function automatic bit ready_next();
    case (ready_mode)
      READY_RANDOM:   return draw(100) < ready_percent;
      READY_PERIODIC: return (cycle % longint'(ready_on + ready_off)) < longint'(ready_on);
      READY_HOLD:     return cycle >= hold_until;
      default:        return 1'b1;
    endcase
  endfunction

  // LLR sink
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_llr_tready <= 1'b0;
    end else begin
      if (i_llr_tvalid && o_llr_tready) begin
        llr_user_t user;
        user = llr_user_t'(i_llr_tuser);
        llr_beats++;
        tag_beats[int'(user.tag)] = tag_beats.exists(int'(user.tag)) ?
            tag_beats[int'(user.tag)] + 1 : 1;
        if (i_llr_tlast) llr_packets++;
      end
      o_llr_tready <= ready_next();
    end
    cycle <= cycle + 1;
  end

  // A-priori source. A hardware reset drops what is queued, because the
  // decoder and the block share their reset.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      apr_queue.delete();
      apr_next_cycle = 0;
      o_apr_tvalid <= 1'b0;
      o_apr_tdata  <= '0;
      o_apr_tlast  <= 1'b0;
      o_apr_tuser  <= '0;
    end else begin
      bit sent;
      sent = o_apr_tvalid && i_apr_tready;
      if (sent) begin
        apr_beats++;
        void'(apr_queue.pop_front());
      end
      if (!o_apr_tvalid || sent) begin
        if (apr_queue.size() > 0 && cycle + 1 >= apr_queue[0].release_cycle &&
            cycle + 1 >= apr_next_cycle && draw(
                100
            ) >= apr_gap_percent) begin
          apr_next_cycle = cycle + 1 + longint'(apr_period);
          o_apr_tvalid <= 1'b1;
          o_apr_tdata  <= apr_queue[0].data;
          o_apr_tlast  <= apr_queue[0].last;
          o_apr_tuser  <= apr_queue[0].user;
        end else begin
          o_apr_tvalid <= 1'b0;
        end
      end
    end
  end

endmodule
