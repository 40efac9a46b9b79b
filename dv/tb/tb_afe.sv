// AFE model: samples the head signal at the instants set by the phase and
// frequency codes, and drives the read and servo gates
module tb_afe
  import sbr_pkg::*;
  import tb_pkg::*;
(
    input  logic                                         i_clk,
    input  logic [    PHASE_W-1:0]                       i_phase,
    input  logic [     FREQ_W-1:0]                       i_freq,
    output logic [NUM_READERS-1:0][LANES-1:0][ADC_W-1:0] o_sample,
    output logic                                         o_read_gate,
    output logic                                         o_servo_gate
);

  localparam int HISTORY = 64;

  tb_media media;
  tb_sector gated[$];

  // Codes reach the ADC word two cycles later. One phase LSB is 1/64 bit and
  // one frequency LSB 2^-18 bit a sample.
  int latency = 2;
  real phase_lsb = 1.0 / 64.0;
  real freq_lsb = 1.0 / 262144.0;
  real offset_ppm = 0.0;

  // Lane 0 position of the next cycle, before the phase code, in bits
  real position = 16.25;
  longint phase_unwrapped;
  logic [PHASE_W-1:0] phase_previous;
  logic [PHASE_W-1:0] phase_history[HISTORY];
  logic [FREQ_W-1:0] freq_history[HISTORY];
  longint cycle;
  int position_file;

  initial begin
    string folder;
    if (!$value$plusargs("outdir=%s", folder)) folder = ".";
    position_file = $fopen({folder, "/position.txt"}, "w");
    $fdisplay(position_file, "# cycle position");
    o_sample        = '0;
    o_read_gate     = 1'b0;
    o_servo_gate    = 1'b0;
    phase_unwrapped = 0;
    phase_previous  = '0;
    cycle           = 0;
    foreach (phase_history[i]) phase_history[i] = '0;
    foreach (freq_history[i]) freq_history[i] = '0;
  end

  function automatic real now_bits();
    return position + real'(phase_unwrapped) * phase_lsb;
  endfunction

  // The phase code is unwrapped by its signed modulo-64 change, so a code that
  // wraps moves the instant by one LSB, never by a whole bit period.
  always @(posedge i_clk) begin
    logic [PHASE_W-1:0] phase_code;
    logic signed [PHASE_W-1:0] phase_step;
    logic signed [FREQ_W-1:0] freq_code;
    longint index;
    real spacing;
    real t;
    bit gate;
    bit servo;

    phase_history[cycle%HISTORY] = i_phase;
    freq_history[cycle%HISTORY]  = i_freq;
    index                        = cycle + 1 - longint'(latency);
    phase_code                   = (index >= 0) ? phase_history[index%HISTORY] : '0;
    freq_code                    = (index >= 0) ? freq_history[index%HISTORY] : '0;
    phase_step                   = phase_code - phase_previous;
    phase_previous               = phase_code;
    phase_unwrapped += longint'(phase_step);
    spacing = (1.0 + offset_ppm * 1e-6) * (1.0 + real'(freq_code) * freq_lsb);

    // Samples for the next edge
    t       = now_bits();
    $fdisplay(position_file, "%0d %.6f", cycle + 1, t);
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        o_sample[reader][lane] <= ADC_W'(media.sample(reader, t + real'(lane) * spacing));
      end
    end

    // Gates follow lane 0 of that cycle
    while (gated.size() > 0 && t >= real'(gated[0].end_bit)) void'(gated.pop_front());
    gate  = 1'b0;
    servo = 1'b0;
    if (gated.size() > 0) begin
      gate = t >= real'(gated[0].first_bit);
      if (gated[0].servo_start >= 0.0)
        servo = t >= gated[0].servo_start && t < gated[0].servo_start + gated[0].servo_len;
    end
    o_read_gate  <= gate;
    o_servo_gate <= servo;

    position += 4.0 * spacing;
    cycle++;
  end

  final $fclose(position_file);

endmodule
