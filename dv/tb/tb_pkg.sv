// Testbench models: random source, head and media, sector format
package tb_pkg;

  localparam int MEDIA_TRACKS = 5;
  localparam int READERS = 3;
  localparam int SINC_HALF = 8;
  localparam real PI = 3.14159265358979;

  // Every record file is flushed at each multiple of this cycle count, so a
  // test can read a run in progress up to the last such cycle
  localparam longint FLUSH_CYCLES = 16384;

  // Read sensitivity of the shingled-recording study, section II-C. The 3x3
  // matrix is separable, so one 3-tap profile serves both directions.
  localparam real H_SIDE = 0.4026;
  localparam real V_PEAK = (1.0 + 2.0 * H_SIDE) * (1.0 + 2.0 * H_SIDE);

  // LLR sink TREADY patterns
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_PERIODIC
  } ready_mode_e;

  // xorshift64* so that a seed gives the same media on every simulator
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function bit next_bit();
      longint unsigned value = next();
      return value[63];
    endfunction

    // Uniform in [0, range)
    function int unsigned below(int unsigned range);
      longint unsigned value = next();
      if (range == 0) return 0;
      return int'(value[63:32] % 64'(range));
    endfunction

    function real uniform();
      longint unsigned value = next();
      return (real'(value[63:11]) + 0.5) / 9007199254740992.0;
    endfunction

    // Box-Muller, one value per call
    function real gaussian();
      real radius = $sqrt(-2.0 * $ln(uniform()));
      return radius * $cos(2.0 * PI * uniform());
    endfunction
  endclass

  // Sector format and the defects placed on one sector
  class tb_sector;
    int index;
    int first_bit;
    int data_start;
    int data_len;
    int end_bit;
    int preamble_len;
    int sync_len;
    logic [31:0] sync_pattern;
    int postamble_len;
    real servo_start = -1.0;
    real servo_len;
  endclass

  // Tracks of bits laid along the down-track axis (track 0 is K, 1 to 3 are
  // T0 to T2, 4 the track above), the 2-D read response and the readers.
  class tb_media;
    tb_rng data_rng;
    tb_rng noise_rng;
    bit track_bits[MEDIA_TRACKS][$];
    real clean[READERS][$];
    tb_sector sectors[$];

    // Channel
    real snr_db = 99.0;
    real adc_peak = 40.0;
    real reader_offset[READERS];
    int gap_bits = 64;

    // Sector format
    int preamble_len = 128;
    logic [31:0] sync_pattern = 32'h0000_a3b5;
    int sync_len = 16;
    int data_len = 256;
    int postamble_len = 64;

    // Defects, in bit positions on the media
    int ta_reader_mask;
    real ta_start;
    real ta_len;
    real ta_height;
    int dropout_reader_mask;
    real dropout_start;
    real dropout_len;
    real dropout_gain;
    int dead_reader = -1;
    real dead_start;
    int dead_stuck;
    int dead_value;

    function new(longint unsigned seed);
      data_rng  = new(seed);
      noise_rng = new(seed + 64'h5151);
      foreach (reader_offset[r]) reader_offset[r] = 0.0;
    endfunction

    // Random bits for every track, then the noiseless response up to the
    // last position whose neighbors are all known
    function void append_bits(int count, int kind, int offset);
      for (int i = 0; i < count; i++) begin
        for (int track = 0; track < MEDIA_TRACKS; track++) begin
          bit value;
          case (kind)
            1:       value = ((offset + i) % 4) < 2;
            2:       value = sync_pattern[sync_len-1-(offset+i)];
            default: value = data_rng.next_bit();
          endcase
          track_bits[track].push_back(value);
        end
      end
      update_clean();
    endfunction

    function void update_clean();
      int last = track_bits[0].size() - 2;
      for (int r = 0; r < READERS; r++) begin
        while (clean[r].size() <= last) begin
          int  k = clean[r].size();
          real sum = 0.0;
          for (int dj = -1; dj <= 1; dj++) begin
            for (int dk = -1; dk <= 1; dk++) begin
              real weight = ((dj == 0) ? 1.0 : H_SIDE) * ((dk == 0) ? 1.0 : H_SIDE);
              int  pos = k - dk;
              if (pos >= 0) sum += weight * (track_bits[r+1+dj][pos] ? 1.0 : -1.0);
            end
          end
          clean[r].push_back(sum);
        end
      end
    endfunction

    // Lay a sector after the given position: gap, preamble, sync mark, data
    // and postamble on every track, bit-aligned
    function tb_sector add_sector(real now_bits);
      tb_sector sector = new();
      int start = int'($ceil(now_bits)) + gap_bits;
      if (track_bits[0].size() < start) append_bits(start - track_bits[0].size(), 0, 0);
      else append_bits(gap_bits, 0, 0);
      sector.index         = sectors.size();
      sector.first_bit     = track_bits[0].size();
      sector.preamble_len  = preamble_len;
      sector.sync_len      = sync_len;
      sector.sync_pattern  = sync_pattern;
      sector.data_len      = data_len;
      sector.postamble_len = postamble_len;
      append_bits(preamble_len, 1, 0);
      append_bits(sync_len, 2, 0);
      sector.data_start = track_bits[0].size();
      append_bits(data_len, 0, 0);
      append_bits(postamble_len, 1, preamble_len + sync_len + data_len);
      sector.end_bit = track_bits[0].size();
      sectors.push_back(sector);
      return sector;
    endfunction

    function bit data_bit(tb_sector sector, int track, int index);
      return track_bits[track][sector.data_start+index];
    endfunction

    // Band-limited interpolation of the sampled response: a Hann-windowed
    // sinc over 16 bit positions, exact at whole bit positions
    function real kernel(real x);
      real ax = (x < 0.0) ? -x : x;
      if (ax >= real'(SINC_HALF)) return 0.0;
      if (ax < 1e-9) return 1.0;
      return ($sin(PI * x) / (PI * x)) * 0.5 * (1.0 + $cos(PI * x / real'(SINC_HALF)));
    endfunction

    function real response(int reader, real t);
      int  base = int'($floor(t));
      real sum = 0.0;
      while (clean[reader].size() <= base + SINC_HALF) append_bits(2 * SINC_HALF, 0, 0);
      for (int k = base - SINC_HALF + 1; k <= base + SINC_HALF; k++) begin
        if (k >= 0) sum += clean[reader][k] * kernel(t - real'(k));
      end
      return sum;
    endfunction

    // One ADC code of a reader at media position t (in bits)
    function int sample (int reader, real t);
      real value;
      real sigma = V_PEAK / (10.0 ** (snr_db / 20.0));
      int  code;
      t     = t + reader_offset[reader];
      value = response(reader, t);
      if (dropout_reader_mask[reader] && t >= dropout_start && t < dropout_start + dropout_len)
        value = value * dropout_gain;
      if (reader == dead_reader && t >= dead_start) value = 0.0;
      value = value * adc_peak / V_PEAK + sigma * adc_peak / V_PEAK * noise_rng.gaussian();
      if (ta_reader_mask[reader] && t >= ta_start && t < ta_start + ta_len)
        value += ta_height * $exp(-3.0 * (t - ta_start) / ta_len);
      if (reader == dead_reader && t >= dead_start && dead_stuck != 0) value = real'(dead_value);
      code = int'(value);
      if (code > 63) code = 63;
      if (code < -64) code = -64;
      return code;
    endfunction
  endclass

endpackage
