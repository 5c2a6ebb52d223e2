// Butterbur-MIMO testbench classes: stimulus, pacing and scoreboard
/* verilator lint_off WIDTHEXPAND */  // counts mix int and longint on purpose
/* verilator lint_off UNUSEDSIGNAL */  // model outputs and struct fields are read in part
/* verilator lint_off VARHIDDEN */  // constructor arguments share the field names
/* verilator lint_off DECLFILENAME */  // the package holds several classes
package bb_tb_pkg;
  import bb_pkg::*;

  `include "bb_model_dpi.svh"

  localparam int unsigned MAX_ERRORS_SHOWN = 20;
  localparam int unsigned MODULATIONS = int'(BB_MOD_MAX) + 1;

  // error bookkeeping
  int errors;
  int errors_shown;

  function automatic void fail(input string msg);
    errors++;
    if (errors_shown < MAX_ERRORS_SHOWN) begin
      errors_shown++;
      $display("ERROR: %s", msg);
    end else if (errors_shown == MAX_ERRORS_SHOWN) begin
      errors_shown++;
      $display("ERROR: further errors are counted, not shown");
    end
  endfunction

  // xorshift64* generator, same sequence in every simulator
  class bb_rng;
    longint unsigned state;

    function new(input longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'd1;
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(input int unsigned n);
      longint unsigned v;
      if (n == 0) return 0;
      v = (next() >> 11) % longint'(n);
      return int'(v);
    endfunction

    function int range(input int lo, input int hi);
      return lo + int'(below(hi - lo + 1));
    endfunction

    function real uniform();
      longint unsigned v;
      v = next() >> 11;
      return (real'(v) + 0.5) / 9007199254740992.0;
    endfunction

    function real gauss();
      real u1;
      real u2;
      u1 = uniform();
      u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction
  endclass

  // one beat of any input port, low bits used by the narrower ports
  class bb_beat;
    logic [BB_LLR_BITS-1:0] data;
    logic [32:0] user;
    logic last;
    int unsigned gap;  // idle cycles before it
    longint at_cycle = -1;  // earliest cycle to present it
  endclass

  // bursts of beats separated by gaps
  class bb_pace;
    int unsigned burst_min = 1;
    int unsigned burst_max = 1;
    int unsigned gap_min   = 0;
    int unsigned gap_max   = 0;
    int          left      = 0;

    function new(input int unsigned burst_min = 1, input int unsigned burst_max = 1,
                 input int unsigned gap_min = 0, input int unsigned gap_max = 0);
      this.burst_min = burst_min;
      this.burst_max = burst_max;
      this.gap_min   = gap_min;
      this.gap_max   = gap_max;
    endfunction

    function int unsigned next_gap(input bb_rng rng);
      int unsigned gap;
      gap = 0;
      if (left <= 0) begin
        left = rng.range(burst_min, burst_max);
        gap  = rng.range(gap_min, gap_max);
      end
      left--;
      return gap;
    endfunction
  endclass

  function automatic bb_pace full_rate();
    bb_pace pace;
    pace = new(1, 1, 0, 0);
    return pace;
  endfunction

  // QAM helpers
  function automatic real qam_scale(input int unsigned mod);
    int unsigned m;
    real es;
    m  = bb_bits_per_axis(mod[BB_MOD_W-1:0]);
    es = 2.0 * (real'((1 << (2 * m))) - 1.0) / 3.0;
    return 1.0 / $sqrt(es);
  endfunction

  function automatic int sat16(input real v);
    int q;
    q = $rtoi(v >= 0.0 ? v + 0.5 : v - 0.5);
    if (q > 32767) q = 32767;
    if (q < -32768) q = -32768;
    return q;
  endfunction

  // Gray label bit k (k = 0 first, the MSB) of odd point s on an axis of m bits
  function automatic bit label_bit(input int s, input int unsigned m, input int unsigned k);
    int unsigned p;
    int unsigned gray;
    p    = unsigned'((s + (1 << m) - 1) / 2);
    gray = p ^ (p >> 1);
    return gray[m-1-k];
  endfunction

  // One packet: descriptor, i.i.d. Rayleigh channel and its beats
  class bb_packet;
    bb_desc_t        desc;
    int unsigned     n_sc;
    int unsigned     n_sym;
    int unsigned     n_s;
    int unsigned     n_rx;
    int unsigned     mods  [                         BB_STREAMS];
    longint unsigned seed;
    real             sigma;
    int              h_re  [];  // Q1.15, see hidx
    int              h_im  [                                 ];

    // antennas the channel source believes in, and random entries in the
    // absent antennas of the data beats
    int unsigned     chan_rx;
    bit              fill_absent;

    function new(input int unsigned id, input int unsigned n_sc, input int unsigned n_sym,
                 input int unsigned n_s, input int unsigned mods[BB_STREAMS],
                 input longint unsigned seed, input real snr_db = -1.0,
                 input int unsigned n_rx = 4);
      bb_rng rng;
      real amp;
      int unsigned top;
      this.n_sc  = n_sc;
      this.n_sym = n_sym;
      this.n_s   = n_s;
      this.n_rx  = n_rx;
      this.seed  = seed;
      this.mods  = mods;
      chan_rx    = n_rx;
      fill_absent = 1'b0;
      rng        = new(seed);

      desc           = '0;
      desc.pkt_id    = id[BB_PKT_W-1:0];
      desc.n_sc      = n_sc[BB_NSC_W-1:0];
      desc.n_sym     = n_sym[BB_NSYM_W-1:0];
      desc.n_streams = n_s[2:0];
      desc.n_rx      = n_rx[BB_NRX_W-1:0];
      for (int j = 0; j < BB_STREAMS; j++) desc.mods[j] = mods[j][BB_MOD_W-1:0];
      desc.deadline = '1;

      // noise from the densest stream unless given
      top           = 0;
      for (int j = 0; j < int'(n_s); j++) if (mods[j] > top) top = mods[j];
      if (snr_db < 0.0) snr_db = 10.0 + 5.0 * real'(top);
      amp = 0.12;
      set_noise(1.0 / (amp * $pow(10.0, -snr_db / 20.0)));

      // Antennas 4 to 7 are drawn after the first four, so a 4-antenna
      // packet gets the channel it got before the array grew.
      h_re          = new[n_sc * 32];
      h_im          = new[n_sc * 32];
      for (int unsigned k = 0; k < n_sc * 32; k++) begin
        h_re[k] = sat16(rng.gauss() * amp * 0.7071067811865476 * 32768.0);
        h_im[k] = sat16(rng.gauss() * amp * 0.7071067811865476 * 32768.0);
      end
    endfunction

    // Noise scale 1/sigma as mantissa and exponent, by default the smallest
    // exponent that keeps the mantissa within 16 bits. sigma follows the
    // coded scale, so the noise is what the detector is told.
    function void set_noise(input real scale, input int g_exp = -1);
      int mant;
      int e;
      e = g_exp;
      if (e < 0) begin
        e = 0;
        while (e < (1 << BB_G_EXP_W) - 1 && scale * 256.0 / real'(1 << e) > 65535.0) e++;
      end
      mant = $rtoi(scale * 256.0 / real'(1 << e) + 0.5);
      if (mant > 65535) mant = 65535;
      if (mant < 1) mant = 1;
      desc.g     = mant[BB_G_W-1:0];
      desc.g_exp = e[BB_G_EXP_W-1:0];
      sigma      = 256.0 / (real'(mant) * real'(1 << e));
    endfunction

    // [sc][antenna][column] for antennas 0 to 3, then the same for 4 to 7
    function int hidx(input int unsigned sc, input int unsigned ant, input int unsigned col);
      return int'(((ant / 4) * n_sc * 16) + ((sc % n_sc) * 16) + (ant % 4) * 4 + col);
    endfunction

    // beats of one column as the source sends them
    function int unsigned groups();
      return (chan_rx > 4) ? 2 : 1;
    endfunction

    function int unsigned chan_total();
      return n_s * n_sc * groups();
    endfunction

    function int unsigned id();
      return int'(desc.pkt_id);
    endfunction

    // N_s x N_rx / 4 beats per subcarrier, TLAST at tlast_beat (default the
    // last one), beats counted over the antenna groups
    function void chan_beats(ref bb_beat q[$], input bb_rng rng, input bb_pace pace,
                             input int tlast_beat = -1, input int extra_beats = 0);
      int unsigned total;
      int unsigned n;
      total = chan_total() + extra_beats;
      if (tlast_beat < 0) tlast_beat = int'(total) - 1;
      n = 0;
      for (int unsigned sc = 0; n < total; sc++) begin
        for (int unsigned col = 0; col < n_s && n < total; col++) begin
          for (int unsigned group = 0; group < groups() && n < total; group++) begin
            bb_beat b;
            bb_chan_user_t u;
            b      = new;
            b.data = '0;
            for (int entry = 0; entry < BB_BEAT_ENTRIES; entry++) begin
              int ant;
              ant = 4 * int'(group) + entry;
              b.data[32*entry+:16]    = 16'(h_re[hidx(sc, ant, col)]);
              b.data[32*entry+16+:16] = 16'(h_im[hidx(sc, ant, col)]);
            end
            u.group      = group[0];
            u.pkt_id     = desc.pkt_id;
            u.column     = col[1:0];
            u.subcarrier = sc[BB_SC_W-1:0];
            b.user       = 33'(u);
            b.last       = (int'(n) == tlast_beat);
            b.gap        = pace.next_gap(rng);
            q.push_back(b);
            n++;
            if (int'(n) > tlast_beat && extra_beats == 0) return;
          end
        end
      end
    endfunction

    // transmitted points of (data symbol, subcarrier), repeatable per symbol
    function void points(input int unsigned data_sym, input int unsigned sc,
                         output int s_re[BB_STREAMS], output int s_im[BB_STREAMS],
                         output real n_re[BB_ANTENNAS], output real n_im[BB_ANTENNAS]);
      bb_rng rng;
      rng = new(seed ^ (64'(data_sym) << 32) ^ 64'(sc) ^ 64'h5151_0000_0000_0000);
      for (int j = 0; j < BB_STREAMS; j++) begin
        int unsigned m;
        m       = bb_bits_per_axis(mods[j][BB_MOD_W-1:0]);
        s_re[j] = 2 * int'(rng.below(1 << m)) - int'((1 << m) - 1);
        s_im[j] = 2 * int'(rng.below(1 << m)) - int'((1 << m) - 1);
      end
      for (int i = 0; i < BB_ANTENNAS; i++) begin
        n_re[i] = rng.gauss() * sigma * 0.7071067811865476;
        n_im[i] = rng.gauss() * sigma * 0.7071067811865476;
      end
    endfunction

    // random entry of an absent antenna, repeatable per vector
    function logic [31:0] absent_entry(input int unsigned sym, input int unsigned sc, input int i);
      bb_rng fill;
      fill = new(seed ^ (64'(sym) << 40) ^ (64'(sc) << 8) ^ 64'(i) ^ 64'hF111_0000_0000_0000);
      return 32'(fill.next());
    endfunction

    // One vector y of (data symbol, subcarrier), sent as symbol sym
    function bb_beat vector_beat(input int unsigned sym, input int unsigned data_sym,
                                 input int unsigned sc, input bit apriori, input bit last);
      bb_beat b;
      bb_rx_user_t u;
      int s_re[BB_STREAMS];
      int s_im[BB_STREAMS];
      real n_re[BB_ANTENNAS];
      real n_im[BB_ANTENNAS];
      points(data_sym, sc, s_re, s_im, n_re, n_im);
      b      = new;
      b.data = '0;
      for (int i = 0; i < BB_ANTENNAS; i++) begin
        real y_re;
        real y_im;
        if (i >= int'(n_rx)) begin
          if (fill_absent) b.data[32*i+:32] = absent_entry(sym, sc, i);
          continue;
        end
        y_re = n_re[i];
        y_im = n_im[i];
        for (int j = 0; j < int'(n_s); j++) begin
          real hr;
          real hi;
          real xr;
          real xi;
          hr = real'(h_re[hidx(sc, i, j)]) / 32768.0;
          hi = real'(h_im[hidx(sc, i, j)]) / 32768.0;
          xr = real'(s_re[j]) * qam_scale(mods[j]);
          xi = real'(s_im[j]) * qam_scale(mods[j]);
          y_re += hr * xr - hi * xi;
          y_im += hr * xi + hi * xr;
        end
        b.data[32*i+:16]    = 16'(sat16(y_re * 32768.0));
        b.data[32*i+16+:16] = 16'(sat16(y_im * 32768.0));
      end
      u.apriori    = apriori;
      u.pkt_id     = desc.pkt_id;
      u.symbol     = sym[BB_SYM_W-1:0];
      u.subcarrier = sc[BB_SC_W-1:0];
      b.user       = 33'(u);
      b.last       = last;
      return b;
    endfunction

    // Vectors of one symbol. data_sym picks the transmitted points, so a
    // second pass repeats the first pass's y under a new symbol number.
    function void symbol_beats(ref bb_beat q[$], input bb_rng rng, input bb_pace pace,
                               input int unsigned sym, input int unsigned data_sym,
                               input bit apriori, input int n_vec = -1);
      if (n_vec < 0) n_vec = int'(n_sc);
      for (int unsigned sc = 0; sc < unsigned'(n_vec); sc++) begin
        bb_beat b;
        b     = vector_beat(sym, data_sym, sc, apriori, sc == unsigned'(n_vec) - 1);
        b.gap = pace.next_gap(rng);
        q.push_back(b);
      end
    endfunction

    // A-priori LLRs of the true bits, mostly right, zero in unused slots. A
    // contrary beat is strong and wrong on every bit, and with junk the
    // slots that no present bit owns hold random values.
    function bb_beat prior_beat(input bb_rng rng, input int unsigned sym,
                                input int unsigned data_sym, input int unsigned sc,
                                input bit contrary = 1'b0, input bit junk = 1'b0);
      bb_beat b;
      bb_prior_user_t u;
      int s_re[BB_STREAMS];
      int s_im[BB_STREAMS];
      real n_re[BB_ANTENNAS];
      real n_im[BB_ANTENNAS];
      points(data_sym, sc, s_re, s_im, n_re, n_im);
      b      = new;
      b.data = '0;
      if (junk)
        for (int slot = 0; slot < BB_SLOTS; slot++) b.data[8*slot+:8] = 8'(rng.below(256));
      for (int j = 0; j < int'(n_s); j++) begin
        int unsigned m;
        m = bb_bits_per_axis(mods[j][BB_MOD_W-1:0]);
        for (int unsigned k = 0; k < 2 * m; k++) begin
          bit value;
          int mag;
          int llr;
          value = (k < m) ? label_bit(s_re[j], m, k) : label_bit(s_im[j], m, k - m);
          if (contrary) begin
            mag   = rng.range(100, 127);
            value = !value;
          end else begin
            mag = rng.range(0, 60);
            if (rng.below(10) == 0) value = !value;
          end
          llr = value ? -mag : mag;
          b.data[8*(BB_SLOTS_PER_STREAM*j+int'(k))+:8] = 8'(llr);
        end
      end
      u.pkt_id     = desc.pkt_id;
      u.symbol     = sym[BB_SYM_W-1:0];
      u.subcarrier = sc[BB_SC_W-1:0];
      b.user       = 33'(u);
      b.last       = 1'b0;
      return b;
    endfunction
  endclass

  // joined vector: its input cycle from the join model, and the port transfer
  typedef struct {
    bb_rx_user_t user;
    logic        last;
    longint      cycle;
    longint      accepted;
  } bb_accepted_t;

  // what the output showed of one vector
  typedef struct {
    longint    stamp;
    longint    transfer;
    bb_flags_t flags;
  } bb_seen_t;

  // Output checks: order and framing against the accepted vectors, bit
  // exactness against the model, and the fixed latency.
  class bb_scoreboard;
    bb_accepted_t accepted           [$];
    longint       last_handoff;
    bit           use_model               = 1;

    // L, and the input cycle to the output buffer write, where the stamp is formed
    longint       latency;
    longint       stamp_delay;

    // figures
    longint       vectors_in;
    longint       data_out;
    longint       markers;
    longint       dropped;
    longint       not_ready_out;
    longint       ready_out;
    longint       index_err_out;
    longint       apriori_used_out;
    longint       apriori_err_out;
    longint       not_ready_pkt[int];
    longint       ready_pkt[int];
    longint       either_form;
    longint       latency_min;
    longint       latency_max;
    longint       empty_min;
    longint       empty_max;
    longint       marker_counts      [$];
    longint       waited;
    longint       wait_max;
    bb_seen_t     seen               [int];

    function new(input longint latency, input longint stamp_delay);
      this.latency     = latency;
      this.stamp_delay = stamp_delay;
      clear_figures();
      reset();
    endfunction

    function void clear_figures();
      vectors_in       = 0;
      data_out         = 0;
      markers          = 0;
      dropped          = 0;
      not_ready_out    = 0;
      ready_out        = 0;
      either_form      = 0;
      index_err_out    = 0;
      apriori_used_out = 0;
      apriori_err_out  = 0;
      not_ready_pkt.delete();
      ready_pkt.delete();
      latency_min = 64'h7FFF_FFFF_FFFF_FFFF;
      latency_max = 0;
      empty_min   = 64'h7FFF_FFFF_FFFF_FFFF;
      empty_max   = 0;
      marker_counts.delete();
      waited   = 0;
      wait_max = 0;
    endfunction

    // time base loads, each from the cycle it shows in
    longint       load_cycle         [$];
    longint       load_value         [$];

    function void time_load(input longint cycle, input longint value);
      load_cycle.push_back(cycle);
      load_value.push_back(value);
    endfunction

    // the time base in a cycle, the cycle number itself until a load
    function longint stamp_of(input longint cycle);
      for (int k = load_cycle.size() - 1; k >= 0; k--)
        if (cycle >= load_cycle[k]) return load_value[k] + (cycle - load_cycle[k]);
      return cycle;
    endfunction

    // The stamp is formed at the buffer write, stamp_delay cycles after the
    // input cycle, so a load in between shows in it.
    function longint stamp_for(input longint cycle);
      return stamp_of(cycle + stamp_delay) - stamp_delay;
    endfunction

    // block reset: vectors in flight are gone
    function void reset();
      load_cycle.delete();
      load_value.delete();
      accepted.delete();
      last_handoff = -1000;
    endfunction

    function void vector_in(input logic [32:0] user, input logic last, input longint cycle,
                            input longint transfer);
      bb_accepted_t a;
      a.user     = bb_rx_user_t'(user);
      a.last     = last;
      a.cycle    = cycle;
      a.accepted = transfer;
      accepted.push_back(a);
      vectors_in++;
      if (cycle != transfer) waited++;
      if (cycle - transfer > wait_max) wait_max = cycle - transfer;
    endfunction

    function bit stamp_ok(input bb_accepted_t a, input logic [63:0] timestamp);
      return timestamp === 64'(stamp_for(a.cycle));
    endfunction

    function void beat_out(input logic [BB_LLR_BITS-1:0] data, input logic [103:0] user_bits,
                           input logic last, input longint first_cycle, input longint cycle);
      bb_llr_user_t user;
      user = bb_llr_user_t'(user_bits);
      if (user.flags.marker) marker_out(data, user, last);
      else data_out_check(data, user, last, first_cycle);
      last_handoff = cycle;
    endfunction

    function void data_out_check(input logic [BB_LLR_BITS-1:0] data, input bb_llr_user_t user,
                                 input logic last, input longint first_cycle);
      bb_accepted_t a;
      longint expected_first;
      longint taken;
      bit [BB_LLR_BITS-1:0] model_data;
      bit [103:0] model_user;
      bit model_last;
      int unsigned ready_known;
      bb_llr_user_t alt;
      data_out++;
      if (user.flags.apriori_used) apriori_used_out++;
      if (user.flags.apriori_err) apriori_err_out++;
      if (user.flags.index_err) index_err_out++;
      if (user.flags.not_ready) begin
        not_ready_out++;
        if (!not_ready_pkt.exists(int'(user.pkt_id))) not_ready_pkt[int'(user.pkt_id)] = 0;
        not_ready_pkt[int'(user.pkt_id)]++;
      end else if (!user.flags.index_err) begin
        ready_out++;
        if (!ready_pkt.exists(int'(user.pkt_id))) ready_pkt[int'(user.pkt_id)] = 0;
        ready_pkt[int'(user.pkt_id)]++;
      end
      if (accepted.size() == 0) begin
        fail($sformatf(
             "output beat pkt %0d sym %0d sc %0d with no accepted vector pending",
             user.pkt_id,
             user.symbol,
             user.subcarrier
             ));
        return;
      end
      a = accepted.pop_front();
      seen[seen_key(a.user.pkt_id, a.user.symbol, a.user.subcarrier)] = '{
          longint'(user.timestamp),
          a.accepted,
          user.flags
      };

      // order and framing
      if (user.subcarrier !== a.user.subcarrier || user.symbol !== a.user.symbol ||
          user.pkt_id !== a.user.pkt_id || last !== a.last || !stamp_ok(a, user.timestamp))
        fail($sformatf(
             {
               "order: got pkt %0d sym %0d sc %0d last %0b ts %0d, ",
               "expected pkt %0d sym %0d sc %0d last %0b input cycle %0d"
             },
             user.pkt_id,
             user.symbol,
             user.subcarrier,
             last,
             user.timestamp,
             a.user.pkt_id,
             a.user.symbol,
             a.user.subcarrier,
             a.last,
             a.cycle
             ));

      // latency: L when the buffer is empty, else right after the previous beat
      taken          = first_cycle - a.cycle;
      expected_first = a.cycle + latency;
      if (last_handoff + 1 > expected_first) expected_first = last_handoff + 1;
      if (taken < latency_min) latency_min = taken;
      if (taken > latency_max) latency_max = taken;
      if (a.cycle + latency > last_handoff) begin
        if (taken < empty_min) empty_min = taken;
        if (taken > empty_max) empty_max = taken;
      end
      if (first_cycle != expected_first)
        fail($sformatf(
             "latency: pkt %0d sym %0d sc %0d input cycle %0d presented at %0d, expected %0d",
             a.user.pkt_id,
             a.user.symbol,
             a.user.subcarrier,
             a.cycle,
             first_cycle,
             expected_first
             ));

      // bit-exact against the model
      if (!use_model) return;
      if (bb_model_pop(model_data, model_user, model_last, ready_known) == 0) begin
        fail($sformatf(
             "model has no beat for pkt %0d sym %0d sc %0d",
             user.pkt_id,
             user.symbol,
             user.subcarrier
             ));
        return;
      end
      model_user[103:40] = 64'(stamp_for(longint'(model_user[103:40])));
      if (data === model_data && user_bits_eq(user, model_user) && last === model_last) return;
      alt                 = bb_llr_user_t'(model_user);
      alt.flags.not_ready = 1'b1;
      if (ready_known == 0 && data === '0 && user_bits_eq(user, alt) && last === model_last) begin
        either_form++;
        return;
      end
      fail($sformatf(
           {
             "data: pkt %0d sym %0d sc %0d ready_known %0d\n  got   user %h last %0b data %h\n",
             "  model user %h last %0b data %h"
           },
           a.user.pkt_id,
           a.user.symbol,
           a.user.subcarrier,
           ready_known,
           user,
           last,
           data,
           model_user,
           model_last,
           model_data
           ));
    endfunction

    function int seen_key(input int unsigned pkt, input int unsigned sym, input int unsigned sc);
      return int'((pkt << 24) | ((sym & 12'hFFF) << 12) | (sc & 12'hFFF));
    endfunction

    // Output of a vector by packet, symbol and subcarrier; stamp -1 if none
    function bb_seen_t seen_of(input int unsigned pkt, input int unsigned sym,
                               input int unsigned sc);
      bb_seen_t none;
      none.stamp    = -1;
      none.transfer = -1;
      none.flags    = '0;
      if (seen.exists(seen_key(pkt, sym, sc))) return seen[seen_key(pkt, sym, sc)];
      return none;
    endfunction

    function bit user_bits_eq(input bb_llr_user_t got, input bit [103:0] expected);
      return (104'(got) === expected);
    endfunction

    function void marker_out(input logic [BB_LLR_BITS-1:0] data, input bb_llr_user_t user, input logic last);
      bb_marker_t m;
      bb_accepted_t a;
      bb_accepted_t first;
      bit [BB_LLR_BITS-1:0] model_data;
      bit [103:0] model_user;
      bit model_last;
      int unsigned ready_known;
      bb_rx_user_t model_first;
      bb_rx_user_t model_rx;
      logic [103:0] user_raw;
      user_raw = 104'(user);
      m = bb_marker_t'(data[$bits(bb_marker_t)-1:0]);
      markers++;
      marker_counts.push_back(longint'(m.count));
      dropped += m.count;
      if (data[BB_LLR_BITS-1:$bits(bb_marker_t)] !== '0 || m.pad0 !== '0 || m.pad1 !== '0)
        fail($sformatf("marker: nonzero reserved TDATA bits %h", data));
      if (last !== 1'b1 || user.subcarrier !== '0 || user.pkt_id !== m.last_pkt ||
          user.symbol !== m.last_symbol || user.flags.marker !== 1'b1 || user_raw[39:33] !== '0)
        fail($sformatf("marker: TUSER %h TLAST %0b does not match its payload %h", user, last, m));
      if (m.count == 0 || m.count > accepted.size()) begin
        fail($sformatf("marker: count %0d with %0d vectors pending", m.count, accepted.size()));
        accepted.delete();
        return;
      end

      // the counted vectors, from the accepted queue
      first = accepted[0];
      for (int unsigned k = 0; k < m.count; k++) a = accepted.pop_front();
      if (first.user.pkt_id !== m.first_pkt || first.user.symbol !== m.first_symbol)
        fail($sformatf(
             "marker: first pkt %0d sym %0d, dropped vectors start at pkt %0d sym %0d",
             m.first_pkt,
             m.first_symbol,
             first.user.pkt_id,
             first.user.symbol
             ));
      if (a.user.pkt_id !== m.last_pkt || a.user.symbol !== m.last_symbol || a.last !== 1'b1)
        fail($sformatf(
             "marker: last pkt %0d sym %0d, count %0d ends at pkt %0d sym %0d last %0b",
             m.last_pkt,
             m.last_symbol,
             m.count,
             a.user.pkt_id,
             a.user.symbol,
             a.last
             ));
      if (!stamp_ok(a, user.timestamp))
        fail($sformatf(
             "marker: timestamp %0d, closing vector's input cycle %0d", user.timestamp, a.cycle));

      // the same number from the model
      if (!use_model) return;
      for (int unsigned k = 0; k < m.count; k++) begin
        if (bb_model_pop(model_data, model_user, model_last, ready_known) == 0) begin
          fail($sformatf("marker: model ran out after %0d of %0d beats", k, m.count));
          return;
        end
        model_rx.pkt_id     = model_user[31:24];
        model_rx.symbol     = model_user[23:12];
        model_rx.subcarrier = model_user[11:0];
        model_rx.apriori    = 1'b0;
        if (k == 0) model_first = model_rx;
      end
      if (model_first.pkt_id !== m.first_pkt || model_first.symbol !== m.first_symbol ||
          model_rx.pkt_id !== m.last_pkt || model_rx.symbol !== m.last_symbol ||
          model_last !== 1'b1)
        fail($sformatf(
             "marker: model beats run pkt %0d sym %0d to pkt %0d sym %0d last %0b, marker %p",
             model_first.pkt_id,
             model_first.symbol,
             model_rx.pkt_id,
             model_rx.symbol,
             model_last,
             m
             ));
    endfunction

    // nothing may remain once the output has drained
    function void final_check();
      bit [BB_LLR_BITS-1:0] model_data;
      bit [103:0] model_user;
      bit model_last;
      int unsigned ready_known;
      if (accepted.size() != 0)
        fail($sformatf(
             "%0d accepted vectors never left, first pkt %0d sym %0d sc %0d",
             accepted.size(),
             accepted[0].user.pkt_id,
             accepted[0].user.symbol,
             accepted[0].user.subcarrier
             ));
      if (use_model && bb_model_pop(model_data, model_user, model_last, ready_known) != 0)
        fail($sformatf("model still expects a beat: user %h", model_user));
    endfunction

    function longint ready_of(input int pkt);
      return ready_pkt.exists(pkt) ? ready_pkt[pkt] : 0;
    endfunction

    function longint not_ready_of(input int pkt);
      return not_ready_pkt.exists(pkt) ? not_ready_pkt[pkt] : 0;
    endfunction

    function void report();
      $display(
          "figures: vectors in %0d, data out %0d (ready %0d, not ready %0d, index error %0d), markers %0d, dropped %0d",
          vectors_in, data_out, ready_out, not_ready_out, index_err_out, markers, dropped);
      if (apriori_used_out + apriori_err_out > 0)
        $display(
            "figures: a-priori used %0d, a-priori error %0d", apriori_used_out, apriori_err_out
        );
      if (data_out > 0)
        $display(
            "figures: latency min %0d max %0d, with empty buffer min %0d max %0d",
            latency_min,
            latency_max,
            empty_min,
            empty_max
        );
      if (either_form > 0)
        $display(
            "figures: %0d beats took the not-ready form where the model allowed it", either_form
        );
      if (waited > 0)
        $display("figures: %0d vectors waited at the join, longest %0d cycles", waited, wait_max);
    endfunction
  endclass

endpackage
