// Seeded channel, noise and a-priori stimulus for the unit testbenches
package bb_stim_pkg;
  import bb_pkg::*;

  localparam real TWO_PI = 6.283185307179586;
  localparam real FULL_SCALE = 32768.0;

  // Stimulus must not depend on the simulator's own random generator, so
  // every case draws from a splitmix64 stream seeded by its name.
  class bb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed;
    endfunction

    function longint unsigned next();
      longint unsigned z;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function int unsigned below(int unsigned n);
      return int'(next() % longint'(n));
    endfunction

    function int range(int lo, int hi);
      return lo + int'(next() % longint'(hi - lo + 1));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function real uniform();
      return (real'(next() >> 11) + 1.0) / 9007199254740992.0;
    endfunction

    function real gauss();
      return $sqrt(-2.0 * $ln(uniform())) * $cos(TWO_PI * uniform());
    endfunction
  endclass

  // FNV-1a over the case name, mixed with the run seed
  function automatic longint unsigned bb_seed(string name, int unsigned run);
    longint unsigned hash = 64'hCBF2_9CE4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      hash = (hash ^ longint'(name[i])) * 64'h0000_0100_0000_01B3;
    end
    return hash ^ (longint'(run) * 64'h9E37_79B9_7F4A_7C15);
  endfunction

  function automatic logic signed [15:0] bb_quant16(real value);
    real scaled = value * FULL_SCALE;
    longint rounded = longint'(scaled);
    if (rounded > 32767) return 16'sd32767;
    if (rounded < -32768) return -16'sd32768;
    return 16'(rounded);
  endfunction

  function automatic int bb_axis_bits(logic [BB_MOD_W-1:0] mod);
    return int'(bb_bits_per_axis(mod));
  endfunction

  function automatic real bb_norm_real(logic [BB_MOD_W-1:0] mod);
    return real'(bb_qam_norm(mod)) / 65536.0;
  endfunction

  function automatic logic [BB_MOD_W-1:0] bb_random_mod(bb_rng rng);
    return BB_MOD_W'(rng.below(int'(BB_MOD_MAX) + 1));
  endfunction

  // odd PAM value for a point index
  function automatic int bb_pam_value(int index, int bits);
    return 2 * index - ((1 << bits) - 1);
  endfunction

  function automatic int bb_gray(int index);
    return index ^ (index >> 1);
  endfunction

  // Floating-point channel and transmitted symbols of one subcarrier
  class bb_channel;
    int n_streams;
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods;
    real h_re[BB_ANTENNAS][BB_STREAMS];
    real h_im[BB_ANTENNAS][BB_STREAMS];
    real sigma;
    logic [BB_G_W-1:0] g;
    logic [BB_G_EXP_W-1:0] g_exp;

    // Complex Gaussian entries with the receive amplitude near a quarter of
    // full scale, and g = 1/sigma for an SNR chosen per the densest stream.
    // The exponent is the smallest that keeps the mantissa in 16 bits.
    function void randomize_channel(bb_rng rng, int streams,
                                    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] stream_mods, real snr_db);
      real h_rms;
      real snr;
      real g_real;
      n_streams = streams;
      mods = stream_mods;
      h_rms = 0.25 / $sqrt(real'(streams));
      for (int i = 0; i < BB_ANTENNAS; i++) begin
        for (int j = 0; j < BB_STREAMS; j++) begin
          h_re[i][j] = rng.gauss() * h_rms / $sqrt(2.0);
          h_im[i][j] = rng.gauss() * h_rms / $sqrt(2.0);
        end
      end
      snr = 10.0 ** (snr_db / 10.0);
      sigma = 0.25 / $sqrt(2.0 * snr);
      g_real = 256.0 / sigma;
      g_exp = '0;
      while (g_real >= 65535.5 && g_exp != '1) begin
        g_real = g_real / 2.0;
        g_exp++;
      end
      if (g_real >= 65535.5 || g_real < 0.5) begin
        $fatal(1, "noise scale %f outside what the descriptor holds", 1.0 / sigma);
      end
      g = BB_G_W'(longint'(g_real));
    endfunction

    function bb_qr_req_t qr_req(logic bank, logic [BB_SC_W-1:0] addr);
      bb_qr_req_t req = '0;
      for (int j = 0; j < BB_STREAMS; j++) begin
        if (j < n_streams) begin
          for (int i = 0; i < BB_ANTENNAS; i++) begin
            req.h[j][i] = {bb_quant16(h_im[i][j]), bb_quant16(h_re[i][j])};
          end
        end
      end
      req.n_streams = 3'(n_streams);
      req.mods = mods;
      req.g = g;
      req.g_exp = g_exp;
      req.bank = bank;
      req.addr = addr;
      return req;
    endfunction

    // y = H x + n for PAM indices idx[stream][axis]
    function logic [BB_ANTENNAS-1:0][2*BB_SAMPLE_W-1:0] receive(bb_rng rng, int idx[BB_STREAMS][2]);
      logic [BB_ANTENNAS-1:0][2*BB_SAMPLE_W-1:0] y;
      for (int i = 0; i < BB_ANTENNAS; i++) begin
        real y_re = sigma * rng.gauss();
        real y_im = sigma * rng.gauss();
        for (int j = 0; j < n_streams; j++) begin
          int  bits = bb_axis_bits(mods[j]);
          real x_re = real'(bb_pam_value(idx[j][0], bits)) * bb_norm_real(mods[j]);
          real x_im = real'(bb_pam_value(idx[j][1], bits)) * bb_norm_real(mods[j]);
          y_re += h_re[i][j] * x_re - h_im[i][j] * x_im;
          y_im += h_re[i][j] * x_im + h_im[i][j] * x_re;
        end
        y[i] = {bb_quant16(y_im), bb_quant16(y_re)};
      end
      return y;
    endfunction
  endclass

  // A-priori LLRs in user slot order that favour the sent bits most of the time
  function automatic logic [BB_LLR_BITS-1:0] bb_random_prior(
      bb_rng rng, int n_streams, logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods, int idx[BB_STREAMS][2]);
    logic [BB_LLR_BITS-1:0] prior = '0;
    for (int u = 0; u < n_streams; u++) begin
      int bits = bb_axis_bits(mods[u]);
      for (int axis = 0; axis < 2; axis++) begin
        int label = bb_gray(idx[u][axis]);
        for (int i = 0; i < bits; i++) begin
          int bit_value = (label >> (bits - 1 - i)) & 1;
          int magnitude = rng.range(0, 127);
          int value = (bit_value == 0) ? magnitude : -magnitude;
          if (rng.chance(20)) value = -value;
          prior[8*(BB_SLOTS_PER_STREAM*u+axis*bits+i)+:8] = 8'(value);
        end
      end
    end
    return prior;
  endfunction

endpackage
