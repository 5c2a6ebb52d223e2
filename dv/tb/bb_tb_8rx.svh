// Eight-receive-antenna tests, included in the testbench module

// channel edits on a generated packet
function automatic void zero_column(input bb_packet p, input int unsigned col);
  for (int unsigned sc = 0; sc < p.n_sc; sc++)
    for (int unsigned ant = 0; ant < BB_ANTENNAS; ant++) begin
      p.h_re[p.hidx(sc, ant, col)] = 0;
      p.h_im[p.hidx(sc, ant, col)] = 0;
    end
endfunction

function automatic void copy_column(input bb_packet p, input int unsigned from,
                                    input int unsigned to);
  for (int unsigned sc = 0; sc < p.n_sc; sc++)
    for (int unsigned ant = 0; ant < BB_ANTENNAS; ant++) begin
      p.h_re[p.hidx(sc, ant, to)] = p.h_re[p.hidx(sc, ant, from)];
      p.h_im[p.hidx(sc, ant, to)] = p.h_im[p.hidx(sc, ant, from)];
    end
endfunction

function automatic int full_scale();
  return (rng.below(2) == 0) ? 32767 : -32768;
endfunction

function automatic void full_scale_column(input bb_packet p, input int unsigned sc,
                                          input int unsigned col);
  for (int unsigned ant = 0; ant < BB_ANTENNAS; ant++) begin
    p.h_re[p.hidx(sc, ant, col)] = full_scale();
    p.h_im[p.hidx(sc, ant, col)] = full_scale();
  end
endfunction

// A generated packet under the best-path check of the corner tests, with
// the vectors the bench will send for it
function automatic void corner_adopt(input bb_packet p, input logic [31:0] settings,
                                     input bb_beat vectors[$]);
  corner_packet_t entry;
  entry.name         = $sformatf("generated_%0d", p.id());
  entry.desc         = p.desc;
  entry.settings     = settings;
  entry.first_chan   = corner_chan.size();
  entry.first_vector = corner_vectors.size();
  entry.first_prior  = corner_priors.size();
  entry.priors       = 0;
  corner_packets.push_back(entry);
  corner_desc[p.id()]    = p.desc;
  corner_setting[p.id()] = settings;
  for (int unsigned sc = 0; sc < p.n_sc; sc++) begin
    logic [BB_STREAMS*BB_ANTENNAS*32-1:0] h;
    h = '0;
    for (int col = 0; col < int'(p.n_s); col++)
      for (int ant = 0; ant < int'(p.n_rx); ant++)
        h[32*(BB_ANTENNAS*col+ant)+:32] = {
          16'(p.h_im[p.hidx(sc, ant, col)]), 16'(p.h_re[p.hidx(sc, ant, col)])
        };
    corner_h[corner_channel_key(p.id(), sc)] = h;
  end
  foreach (vectors[n]) begin
    bb_rx_user_t u;
    u = bb_rx_user_t'(vectors[n].user);
    corner_y[corner_vector_key(p.id(), u.symbol, u.subcarrier)] =
        vectors[n].data[BB_ANTENNAS*32-1:0];
  end
endfunction

// settings, descriptor and channel, then the given vectors at the end of the QR time
task automatic send_with_vectors(input bb_packet p, input logic [31:0] settings,
                                 input bb_beat vectors[$], input bb_pace chan);
  int k;
  longint t;
  write_settings(settings);
  push_packet(p);
  k = chan_tlast_cycles.size();
  queue_chan(p, chan);
  wait_chan_last(k, t);
  if (vectors.size() > 0) vectors[0].at_cycle = qr_ready_cycle(p, t);
  foreach (vectors[n]) u_rx_src.push(vectors[n]);
endtask

function automatic void plain_vectors(input bb_packet p, ref bb_beat q[$]);
  q.delete();
  for (int unsigned s = 0; s < p.n_sym; s++) p.symbol_beats(q, rng, line_pace(), s, s, 1'b0);
endfunction

function automatic string shape_text(input bb_packet p);
  return $sformatf("%0dx%0d", p.n_rx, p.n_s);
endfunction

// 8x1 to 8x4 with one modulation on every stream, each of the six, then
// multi-user packets whose streams rotate through the modulations
task automatic test_rx8_shapes();
  bb_packet packets[$];
  int unsigned n_sc;
  longint vectors;
  n_sc    = arg("NSC", 16);
  vectors = 0;
  cover_declare_shapes();
  layout_start();
  for (int unsigned n_s = 1; n_s <= BB_STREAMS; n_s++)
    for (int unsigned m = 0; m < MODULATIONS; m++)
      packets.push_back(new_packet(n_sc, 1, n_s, '{m, m, m, m}, -1.0, 8));
  for (int unsigned n_s = 2; n_s <= BB_STREAMS; n_s++)
    for (int unsigned v = 0; v < MODULATIONS; v++) begin
      int unsigned mods[BB_STREAMS];
      for (int j = 0; j < BB_STREAMS; j++) mods[j] = (v + 2 * j + 1) % MODULATIONS;
      packets.push_back(new_packet(n_sc, 1, n_s, mods, -1.0, 8));
    end
  foreach (packets[n]) begin
    send_packet_4096(packets[n], settings_word(n % 2, 0, 2, 127, 2), 1);
    vectors += packets[n].n_sc;
  end
  drain();
  foreach (packets[n])
    if (sb.ready_of(packets[n].id()) == n_sc) begin
      for (int j = 0; j < int'(packets[n].n_s); j++)
        cover_shape(packets[n].n_s, packets[n].mods[j], packets[n].n_rx);
      cover_qr_mode(packets[n].n_s, packets[n].n_rx, packets[n].desc.qr_mmse);
    end
  foreach (packets[n])
    require(sb.ready_of(packets[n].id()) == n_sc, $sformatf(
            "rx8_shapes: %s packet %0d, modulations%s, %0d of %0d vectors ready",
            shape_text(packets[n]), packets[n].id(), mods_text(packets[n]),
            sb.ready_of(packets[n].id()), n_sc));
  expect_no_not_ready("rx8_shapes");
  layout_finish("rx8_shapes", vectors);
endtask

// 4- and 8-antenna packets back to back, the channel of each going in while
// the one before is detected, so that each bank holds both antenna counts
task automatic test_rx_alternate();
  int unsigned antennas[6] = '{4, 8, 8, 4, 4, 8};
  int unsigned streams[6] = '{4, 4, 2, 3, 1, 3};
  bb_packet packets[6];
  longint data_start[6];
  longint last_beat[6];
  int unsigned n_sc;
  int k;
  n_sc = arg("NSC", 48);
  foreach (packets[n]) begin
    int unsigned mods[BB_STREAMS];
    random_mods(streams[n], mods);
    packets[n] = new_packet(n_sc, 2, streams[n], mods, -1.0, antennas[n]);
    $display("packet %0d: %s, bank %0d, modulations%s", packets[n].id(), shape_text(packets[n]),
             n % 2, mods_text(packets[n]));
  end
  k = chan_tlast_cycles.size();
  foreach (packets[n]) begin
    push_packet(packets[n]);
    queue_chan(packets[n], chan_pace());
    if (n > 0) u_chan_src.pending[0].at_cycle = data_start[n-1];
    wait_chan_last(k + n, last_beat[n]);
    data_start[n] = qr_ready_cycle(packets[n], last_beat[n]);
    queue_symbols(packets[n], 0, packets[n].n_sym, line_pace(), data_start[n]);
  end
  drain();
  foreach (packets[n]) begin
    require(sb.ready_of(packets[n].id()) == n_sc * packets[n].n_sym, $sformatf(
            "rx_alternate: %s packet %0d not all ready", shape_text(packets[n]),
            packets[n].id()));
    if (n > 0)
      require(last_beat[n] > first_vector_cycle[2*(n-1)], $sformatf(
              "rx_alternate: the channel of packet %0d did not overlap the data before it",
              packets[n].id()));
  end
  expect_no_not_ready("rx_alternate");
endtask

// 4096 subcarriers of 8x4 at one vector per clock, then 4x1, every vector at L
task automatic test_full_rate_8x4();
  bb_packet dense;
  bb_packet sparse;
  int unsigned mods[BB_STREAMS];
  longint start;
  longint dense_min;
  longint dense_max;
  int first;
  int unsigned n_sc;
  n_sc = arg("NSC", 4096);
  random_mods(4, mods);
  dense = new_packet(n_sc, 1, 4, mods, -1.0, 8);
  run_packet(dense, full_rate(), full_rate(), start);
  drain();
  dense_min = sb.latency_min;
  dense_max = sb.latency_max;
  first     = first_vector_cycle.size();
  sparse    = new_packet(arg("NSC_4X1", 256), 1, 1, '{3, 0, 0, 0});
  run_packet(sparse, full_rate(), full_rate(), start);
  drain();
  $display("8x4: %0d vectors, latency min %0d max %0d; with 4x1 min %0d max %0d; L %0d",
           n_sc, dense_min, dense_max, sb.latency_min, sb.latency_max, LATENCY);
  require(rx_tlast_cycles.size() == 2 && rx_tlast_cycles[0] - first_vector_cycle[0] == n_sc - 1 &&
              rx_tlast_cycles[1] - first_vector_cycle[first] == sparse.n_sc - 1,
          "full_rate_8x4: the data input did not take one vector per clock");
  require(dense_min == LATENCY && dense_max == LATENCY,
          "full_rate_8x4: not every 8x4 vector came out at L");
  require(sb.latency_min == LATENCY && sb.latency_max == LATENCY,
          "full_rate_8x4: not every 4x1 vector came out at L");
  require(sb.ready_of(dense.id()) == n_sc && sb.ready_of(sparse.id()) == sparse.n_sc,
          "full_rate_8x4: not every vector came out ready");
  expect_no_not_ready("full_rate_8x4");
endtask

// data exactly 2 N + 200 cycles after the last channel beat, at N = 1 and
// N = 4096, for 4x1, 4x4, 8x1 and 8x4
task automatic test_qr_time_8rx();
  int unsigned sizes[2];
  int unsigned antennas[4] = '{4, 4, 8, 8};
  int unsigned streams[4] = '{1, 4, 1, 4};
  sizes = '{1, arg("NSC", 4096)};
  foreach (sizes[z])
    foreach (antennas[s]) begin
      bb_packet p;
      int k;
      int first_count;
      longint first_beat_cycle;
      longint last_beat;
      longint start;
      int first_index;
      p = new_packet(sizes[z], 1, streams[s], '{5, 0, 3, 1}, -1.0, antennas[s]);
      push_packet(p);
      k           = chan_tlast_cycles.size();
      first_index = chan_first_cycles.size();
      queue_chan(p, full_rate());
      wait_chan_last(k, last_beat);
      first_beat_cycle = chan_first_cycles[first_index];
      start       = qr_ready_cycle(p, last_beat);
      first_count = first_vector_cycle.size();
      queue_symbols(p, 0, 1, full_rate(), start);
      drain();
      $display("%s, %0d subcarriers: channel took %0d cycles for %0d beats, data at %0d (+%0d)",
               shape_text(p), sizes[z], last_beat - first_beat_cycle + 1, p.chan_total(),
               first_vector_cycle[first_count], first_vector_cycle[first_count] - last_beat);
      require(first_vector_cycle[first_count] == start, $sformatf(
              "qr_time_8rx: first vector accepted at %0d, not %0d",
              first_vector_cycle[first_count], start));
      require(sb.not_ready_of(p.id()) == 0 && sb.ready_of(p.id()) == sizes[z], $sformatf(
              "qr_time_8rx %s N %0d: %0d not ready, %0d ready", shape_text(p), sizes[z],
              sb.not_ready_of(p.id()), sb.ready_of(p.id())));
      // two beats a matrix keep up with the QR
      if (antennas[s] == 8)
        require(last_beat - first_beat_cycle + 1 == p.chan_total(), $sformatf(
                "qr_time_8rx: %s channel of %0d beats took %0d cycles", shape_text(p),
                p.chan_total(), last_beat - first_beat_cycle + 1));
      else if (streams[s] == 1 && sizes[z] > 2)
        require(last_beat - first_beat_cycle + 1 >= 2 * sizes[z] - 4,
                "qr_time_8rx: 4x1 channel taken faster than one beat every second cycle");
    end
endtask

// 8x4 with a zero column at each position, then two rank-deficient 8x4
// packets, under the best-path check
task automatic test_rx8_rank_deficient();
  bb_packet packets[6];
  bb_beat q[$];
  int unsigned n_sc;
  int zero_rows;
  n_sc = arg("NSC", 12);
  corner_begin();
  foreach (packets[n]) begin
    logic [31:0] settings;
    packets[n] = new_packet(n_sc, 2, 4, '{1, 2, 0, 3}, -1.0, 8);
    if (n < 4) zero_column(packets[n], n);
    else if (n == 4) copy_column(packets[n], 1, 3);
    else begin
      copy_column(packets[n], 0, 2);
      copy_column(packets[n], 1, 3);
    end
    plain_vectors(packets[n], q);
    settings = settings_word(n % 2, 0, 2, 127, 2);
    corner_adopt(packets[n], settings, q);
    send_with_vectors(packets[n], settings, q, chan_pace());
  end
  drain();

  // a zero column sorts first and gives a zero diagonal there
  zero_rows = 0;
  for (int n = 0; n < 4; n++)
    for (int unsigned sc = 0; sc < n_sc; sc++) begin
      bb_chan_row_t row;
      row = packet_row(packets[n], sc);
      if (row.zero_diag[0] && row.perm[0] == 2'(n)) zero_rows++;
      else
        fail($sformatf("rx8_rank_deficient: column %0d zero, sc %0d: perm[0] %0d zero_diag %b",
                       n, sc, row.perm[0], row.zero_diag));
    end
  for (int n = 4; n < 6; n++) begin
    int smallest;
    smallest = 1 << BB_R_W;
    for (int unsigned sc = 0; sc < n_sc; sc++) begin
      bb_chan_row_t row;
      row = packet_row(packets[n], sc);
      for (int k = 0; k < 4; k++)
        if (int'(row.r_diag[k]) < smallest) smallest = int'(row.r_diag[k]);
    end
    $display("figures: rank-deficient packet %0d, smallest diagonal of R %0d", packets[n].id(),
             smallest);
  end
  $display("figures: %0d rows with the zero column first", zero_rows);
  corner_finish("rx8_rank_deficient");
endtask

// Full-scale 8-antenna channel columns and vectors at g = 0xFFFF, exponent
// 7. The full-scale column moves from subcarrier to subcarrier, and the
// others stay below the scaled-column limit at 4096-QAM, so it is strictly
// the largest and must sort last.
task automatic test_rx8_saturation();
  bb_packet packets[2];
  int unsigned streams[2] = '{4, 3};
  bb_beat q[$];
  int unsigned n_sc;
  int strongest;
  n_sc      = arg("NSC", 12);
  strongest = 0;
  corner_begin();
  foreach (packets[n]) begin
    logic [31:0] settings;
    packets[n] = new_packet(n_sc, 2, streams[n], '{5, 5, 5, 5}, -1.0, 8);
    packets[n].set_noise(65535.0 * 128.0 / 256.0, 7);
    require(packets[n].desc.g == 16'hFFFF && packets[n].desc.g_exp == 3'd7,
            "rx8_saturation: g not at its largest");
    for (int unsigned sc = 0; sc < n_sc; sc++) full_scale_column(packets[n], sc, sc % streams[n]);
    plain_vectors(packets[n], q);
    foreach (q[v])
      for (int i = 0; i < BB_ANTENNAS; i++) q[v].data[32*i+:32] = {16'(full_scale()), 16'(full_scale())};
    settings = settings_word(n % 2, 0, 2, 127, 2);
    corner_adopt(packets[n], settings, q);
    send_with_vectors(packets[n], settings, q, chan_pace());
  end
  drain();
  foreach (packets[n])
    for (int unsigned sc = 0; sc < n_sc; sc++) begin
      bb_chan_row_t row;
      row = packet_row(packets[n], sc);
      if (row.perm[streams[n]-1] == 2'(sc % streams[n])) strongest++;
      else
        fail($sformatf("rx8_saturation: packet %0d sc %0d: full-scale column %0d at sorted position %0d",
                       packets[n].id(), sc, sc % streams[n], row.perm[streams[n]-1]));
    end
  $display("figures: %0d rows with the full-scale column sorted last", strongest);
  corner_finish("rx8_saturation");
  require(corner_saturated_ytil > 0, "rx8_saturation: t was never clamped");
endtask

// A 4-antenna packet with random entries 4 to 7 in its data beats gives
// exactly the LLRs of the same packet with zeros there
logic [BB_LLR_BITS-1:0] absent_out[longint];

task automatic absent_watch();
  forever begin
    @(negedge clk);
    if (!in_reset && llr_tvalid && llr_tready && !llr_tuser[32]) begin
      bb_llr_user_t user;
      user = bb_llr_user_t'(llr_tuser);
      absent_out[corner_vector_key(user.pkt_id, user.symbol, user.subcarrier)] = llr_tdata;
    end
  end
endtask

task automatic test_absent_entries();
  int unsigned streams[2] = '{4, 2};
  int unsigned n_sc;
  int filled;
  int compared;
  n_sc     = arg("NSC", 24);
  filled   = 0;
  compared = 0;
  fork
    absent_watch();
  join_none
  foreach (streams[s]) begin
    bb_packet plain;
    bb_packet noisy;
    int unsigned mods[BB_STREAMS];
    bb_beat q[$];
    longint start;
    random_mods(streams[s], mods);
    plain = new_packet(n_sc, 2, streams[s], mods);
    noisy = new(next_id, n_sc, 2, streams[s], mods, plain.seed, -1.0, 4);
    next_id           = (next_id + 1) % 256;
    noisy.fill_absent = 1'b1;
    run_packet(plain, chan_pace(), line_pace(), start);
    plain_vectors(noisy, q);
    foreach (q[v]) if (q[v].data[BB_ANTENNAS*32-1:128] != '0) filled++;
    send_with_vectors(noisy, SETTINGS_RESET, q, chan_pace());
    drain();
    for (int unsigned sym = 0; sym < 2; sym++)
      for (int unsigned sc = 0; sc < n_sc; sc++) begin
        longint a;
        longint b;
        a = corner_vector_key(plain.id(), sym, sc);
        b = corner_vector_key(noisy.id(), sym, sc);
        if (!absent_out.exists(a) || !absent_out.exists(b))
          fail($sformatf("absent_entries: sym %0d sc %0d missing at the output", sym, sc));
        else if (absent_out[a] !== absent_out[b])
          fail($sformatf("absent_entries: 4x%0d sym %0d sc %0d: %h with zeros, %h with random entries 4 to 7",
                         streams[s], sym, sc, absent_out[a], absent_out[b]));
        else compared++;
      end
    require(sb.ready_of(noisy.id()) == 2 * n_sc, "absent_entries: packet not all ready");
  end
  $display("figures: %0d vectors with random entries 4 to 7, %0d compared equal", filled, compared);
  require(filled == 2 * 2 * n_sc, "absent_entries: some vectors had zeros in entries 4 to 7");
  expect_no_not_ready("absent_entries");
endtask

// reset right after the first beat of an 8x1 packet, whose source runs on;
// the beat of group 1 that follows must not start a packet
task automatic test_rx8_reset_half_column();
  bb_packet cut;
  bb_packet next;
  longint beats_before;
  longint t;
  int k;
  int unsigned n_sc;
  n_sc = arg("NSC", (CFG.subcarriers < 32) ? CFG.subcarriers : 32);
  cut  = new_packet(n_sc, 1, 1, '{2, 0, 0, 0}, -1.0, 8);
  next = new_packet(n_sc, 2, 1, '{3, 0, 0, 0}, -1.0, 8);
  push_packet(cut);
  beats_before = chan_beats;
  queue_chan(cut, full_rate());

  // The first beat transfers at the edge that asserts the reset.
  do @(negedge clk); while (!(chan_tvalid && chan_tready));
  do_reset(3);
  require(chan_beats == beats_before + 1, $sformatf(
          "rx8_reset_half_column: %0d beats taken before the reset, expected 1",
          chan_beats - beats_before));

  // the rest of the cut channel is dropped at once, with no descriptor in the queue
  for (int n = 0; n < int'(cut.chan_total()) + 20 && !u_chan_src.idle(); n++) @(negedge clk);
  wait_cycles(4);
  require(u_chan_src.idle(), "rx8_reset_half_column: a beat after the reset waited at the port");
  expect_count(BB_EV_FRAMING_DROP, cut.chan_total() - 1);

  k = chan_tlast_cycles.size();
  push_packet(next);
  queue_chan(next, full_rate());
  wait_chan_last(k, t);
  queue_symbols(next, 0, next.n_sym, full_rate(), qr_ready_cycle(next, t));
  drain();
  require(sb.ready_of(next.id()) == n_sc * next.n_sym && sb.not_ready_of(next.id()) == 0,
          "rx8_reset_half_column: the packet after reset is not complete and ready");
  expect_count(BB_EV_FRAMING_DROP, cut.chan_total() - 1);
endtask

// Beats whose antenna group differs from the one their count gives
task automatic group_case(input string what, input bb_packet p, input bb_beat beats[$],
                          input int unsigned kept);
  int k;
  longint t;
  longint count;
  push_packet(p);
  k = chan_tlast_cycles.size();
  foreach (beats[n]) u_chan_src.push(beats[n]);
  wait_chan_last(k, t);
  queue_symbols(p, 0, p.n_sym, line_pace(), qr_ready_cycle(p, t));
  drain();
  $display("%s: %0d ready, %0d not ready of %0d", what, sb.ready_of(p.id()),
           sb.not_ready_of(p.id()), p.n_sc * p.n_sym);
  require(sb.ready_of(p.id()) == kept * p.n_sym &&
              sb.not_ready_of(p.id()) == (p.n_sc - kept) * p.n_sym,
          $sformatf("%s: expected %0d subcarriers kept", what, kept));
  cover_channel_length(p.desc, beats);
endtask

task automatic test_rx8_group_check();
  bb_packet p;
  bb_beat beats[$];
  int unsigned n_sc;
  int unsigned cut;
  longint start;
  n_sc = arg("NSC", 16);
  cover_declare_channel();

  // 4-antenna beats to an 8-antenna descriptor: nothing kept
  p         = new_packet(n_sc, 1, 2, '{1, 0, 0, 0}, -1.0, 8);
  p.chan_rx = 4;
  p.chan_beats(beats, rng, chan_pace());
  group_case("8x2 sent as 4x2", p, beats, 0);
  expect_count(BB_EV_CHANNEL_LENGTH, 1);

  // the group-1 beat of column 0 missing at one subcarrier
  cut = n_sc / 2 + 1;
  p   = new_packet(n_sc, 2, 3, '{0, 2, 1, 0}, -1.0, 8);
  beats.delete();
  p.chan_beats(beats, rng, chan_pace());
  beats.delete(2 * 3 * cut + 1);
  group_case("8x3 without one group-1 beat", p, beats, cut);
  expect_count(BB_EV_CHANNEL_LENGTH, 2);

  // 8-antenna beats to a 4-antenna descriptor: beat 1 carries group 1
  p         = new_packet(n_sc, 1, 2, '{3, 1, 0, 0});
  p.chan_rx = 8;
  beats.delete();
  p.chan_beats(beats, rng, chan_pace());
  group_case("4x2 sent as 8x2", p, beats, 0);
  expect_count(BB_EV_CHANNEL_LENGTH, 3);

  // the last beat in the wrong group and without TLAST, one beat late with
  // it: a single CHANNEL_LENGTH, the last subcarrier lost
  p = new_packet(n_sc, 1, 1, '{5, 0, 0, 0}, -1.0, 8);
  beats.delete();
  p.chan_beats(beats, rng, chan_pace(), -1, 1);
  begin
    bb_chan_user_t user;
    user                           = bb_chan_user_t'(beats[p.chan_total()-1].user[$bits(bb_chan_user_t)-1:0]);
    user.group                     = 1'b0;
    beats[p.chan_total()-1].user   = 33'(user);
  end
  group_case("8x1 with its last beat in group 0", p, beats, n_sc - 1);
  expect_count(BB_EV_CHANNEL_LENGTH, 4);
  expect_count(BB_EV_FRAMING_DROP, 0);

  // the group-0 beat of column 0 missing at one subcarrier, so a group-1
  // beat comes where group 0 is due
  cut = n_sc / 2 - 1;
  p   = new_packet(n_sc, 1, 2, '{3, 0, 0, 0}, -1.0, 8);
  beats.delete();
  p.chan_beats(beats, rng, chan_pace());
  beats.delete(2 * 2 * cut);
  group_case("8x2 without one group-0 beat", p, beats, cut);
  expect_count(BB_EV_CHANNEL_LENGTH, 5);

  // the last beat in the wrong group with its TLAST: the packet ends there
  p = new_packet(n_sc, 1, 2, '{2, 1, 0, 0}, -1.0, 8);
  beats.delete();
  p.chan_beats(beats, rng, chan_pace());
  begin
    bb_chan_user_t user;
    user                         = bb_chan_user_t'(beats[p.chan_total()-1].user[$bits(bb_chan_user_t)-1:0]);
    user.group                   = 1'b0;
    beats[p.chan_total()-1].user = 33'(user);
  end
  group_case("8x2 with its TLAST beat in group 0", p, beats, n_sc - 1);
  expect_count(BB_EV_CHANNEL_LENGTH, 6);
  expect_count(BB_EV_FRAMING_DROP, 0);

  // and a packet that follows is whole
  p = new_packet(n_sc, 2, 2, '{4, 2, 0, 0}, -1.0, 8);
  run_packet(p, chan_pace(), line_pace(), start);
  drain();
  require(sb.ready_of(p.id()) == n_sc * p.n_sym, "rx8_group_check: the packet after is not whole");
  expect_count(BB_EV_CHANNEL_LENGTH, 6);
  expect_count(BB_EV_FRAMING_DROP, 0);
endtask

// every antenna count code other than 4 and 8 is refused, and DESC_NRX holds it
task automatic test_antenna_codes();
  bb_packet p;
  bb_packet q;
  bb_desc_t d;
  bit accepted;
  int invalid;
  longint start;
  p       = new_packet(8, 2, 2, '{1, 1, 0, 0}, -1.0, 8);
  invalid = 0;
  for (int code = 0; code < (1 << BB_NRX_W); code++) begin
    if (code == 4 || code == 8) continue;
    d      = p.desc;
    d.n_rx = code[BB_NRX_W-1:0];
    push_desc(d, accepted);
    invalid++;
    require(!accepted, $sformatf("antenna_codes: the model took N_rx %0d", code));
    apb_check(REG_DESC_NRX, 32'(code), $sformatf("antenna_codes: DESC_NRX after writing %0d", code));
    apb_check(REG_QUEUE_STATUS, 32'd0, $sformatf("antenna_codes: QUEUE_STATUS after N_rx %0d", code));
  end
  expect_count(BB_EV_DESC_INVALID, invalid);
  check_events();

  // both valid counts after them
  run_packet(p, chan_pace(), line_pace(), start);
  q = new_packet(8, 2, 3, '{2, 0, 1, 0});
  run_packet(q, chan_pace(), line_pace(), start);
  drain();
  apb_check(REG_DESC_NRX, 32'(BB_NRX_4), "antenna_codes: DESC_NRX after the last push");
  require(sb.ready_of(p.id()) == 16 && sb.ready_of(q.id()) == 16,
          "antenna_codes: the packets after the refused pushes are not all ready");
  expect_count(BB_EV_DESC_INVALID, invalid);
endtask

// flagged passes at 8x4: ordinary and contrary a-priori beats, both LLR modes
task automatic test_apriori_8x4();
  int unsigned mods[4][BB_STREAMS] = '{'{1, 1, 1, 1}, '{5, 0, 3, 2}, '{2, 4, 1, 0}, '{0, 5, 5, 0}};
  int unsigned n_sc;
  longint flagged;
  longint vectors;
  n_sc    = arg("NSC", 16);
  flagged = 0;
  vectors = 0;
  layout_start();
  for (int variant = 0; variant < 4; variant++) begin
    bb_packet p;
    bit contrary;
    bit extrinsic;
    contrary  = (variant >= 2);
    extrinsic = variant[0];
    p         = new_packet(n_sc, 3, 4, mods[variant], -1.0, 8);
    $display("packet %0d: 8x4, modulations%s, %s prior, %s LLRs", p.id(), mods_text(p),
             contrary ? "contrary" : "ordinary", extrinsic ? "extrinsic" : "a-posteriori");
    send_packet_4096(p, settings_word(0, extrinsic, 2, 127, contrary ? 7 : 2), 1, 2, contrary,
                     variant[0]);
    flagged += 2 * p.n_sc;
    vectors += p.n_sc * p.n_sym;
    drain();
  end
  $display("a-priori used %0d, a-priori error %0d, prior beats taken %0d", sb.apriori_used_out,
           sb.apriori_err_out, prior_beats);
  require(sb.apriori_used_out == flagged && sb.apriori_err_out == 0 && prior_beats == flagged,
          "apriori_8x4: not every flagged vector was joined with its beat");
  expect_count(BB_EV_APRIORI_ERROR, 0);
  expect_no_not_ready("apriori_8x4");
  layout_finish("apriori_8x4", vectors);
endtask

// Multi-user 8x4 packets of QPSK and 4096-QAM users at 50 dB. R is not
// visible at the ports, so the bench reads each row as the QR wrote it into
// the channel memory and requires every R part within the 21-bit range short
// of its limits.
task automatic test_mixed_8x4_50db();
  bb_packet packets[3];
  int unsigned mods[3][BB_STREAMS] = '{'{5, 0, 5, 0}, '{0, 5, 5, 0}, '{0, 0, 0, 5}};
  int unsigned n_sc;
  longint vectors;
  n_sc    = arg("NSC", 48);
  vectors = 0;
  layout_start();
  foreach (packets[n]) begin
    packets[n] = new_packet(n_sc, 2, 4, mods[n], -1.0, 8);
    packets[n].set_noise(1.0 / (2.0 * 0.12 * $pow(10.0, -50.0 / 20.0)));
    send_packet_4096(packets[n], settings_word(n % 2, 0, 2, 127, 2), 2);
    vectors += packets[n].n_sc * packets[n].n_sym;
  end
  drain();
  foreach (packets[n]) begin
    int largest;
    int saturated;
    saturated = r_headroom(packets[n], largest);
    $display("packet %0d: 8x4, modulations%s, g %0d x 2^%0d, largest R part %0d of %0d, %0d saturated",
             packets[n].id(), mods_text(packets[n]), packets[n].desc.g, packets[n].desc.g_exp,
             largest, (1 << (BB_R_W - 1)) - 1, saturated);
    require(saturated == 0 && largest > 0, $sformatf(
            "mixed_8x4_50db: packet %0d has %0d saturated R parts, the largest %0d",
            packets[n].id(), saturated, largest));
  end
  foreach (packets[n])
    require(sb.ready_of(packets[n].id()) == packets[n].n_sc * packets[n].n_sym,
            $sformatf("mixed_8x4_50db: packet %0d not all ready", packets[n].id()));
  expect_no_not_ready("mixed_8x4_50db");
  layout_finish("mixed_8x4_50db", vectors);
endtask

// R parts of one row at the limits of their words, and the largest magnitude
function automatic int row_saturated(input bb_chan_row_t row, input int unsigned n_s,
                                     inout int largest);
  int parts[$];
  int saturated;
  saturated = 0;
  for (int k = 0; k < int'(n_s); k++) parts.push_back(int'($signed(row.r_diag[k])));
  for (int n = 0; n < BB_OFFDIAG; n++) begin
    parts.push_back(int'($signed(row.r_off[n][BB_R_W-1:0])));
    parts.push_back(int'($signed(row.r_off[n][2*BB_R_W-1:BB_R_W])));
  end
  foreach (parts[n]) begin
    int magnitude;
    magnitude = (parts[n] < 0) ? -parts[n] : parts[n];
    if (magnitude > largest) largest = magnitude;
    if (parts[n] >= (1 << (BB_R_W - 1)) - 1 || parts[n] <= -(1 << (BB_R_W - 1))) saturated++;
  end
  return saturated;
endfunction

// the rows the block wrote for a case-file packet
function automatic int corner_r_headroom(input int index, output int largest);
  bb_desc_t desc;
  int saturated;
  desc      = corner_packets[index].desc;
  saturated = 0;
  largest   = 0;
  for (int unsigned sc = 0; sc < desc.n_sc; sc++) begin
    bb_chan_row_t row;
    if (written_row(desc.pkt_id, sc, row)) saturated += row_saturated(row, desc.n_streams, largest);
  end
  return saturated;
endfunction

function automatic bit corner_all_8rx(input string name);
  foreach (corner_packets[n])
    if (corner_packets[n].desc.n_rx != BB_NRX_8) begin
      fail($sformatf("%s: packet %s has %0d antennas", name, corner_packets[n].name,
                     corner_packets[n].desc.n_rx));
      return 1'b0;
    end
  return 1'b1;
endfunction

// 8x4 packets of dv/tests/cases: zero and matched columns, rank-deficient channels
task automatic test_rx8_corner_rank_deficient();
  corner_start("rx8_rank_deficient");
  void'(corner_all_8rx("rx8_corner_rank_deficient"));
  corner_run_all(chan_pace(), line_pace());
  corner_finish("rx8_corner_rank_deficient");
  for (int k = 0; k < BB_STREAMS; k++)
    require(corner_zero_diag[k] > 0, $sformatf(
            "rx8_corner_rank_deficient: no zero diagonal at sorted position %0d", k));
endtask

// full-scale 8-antenna channel, vectors and a-priori LLRs at the largest g
task automatic test_rx8_corner_saturation();
  corner_start("rx8_saturation");
  void'(corner_all_8rx("rx8_corner_saturation"));
  foreach (corner_packets[n])
    require(corner_packets[n].desc.g == 16'hFFFF, "rx8_corner_saturation: g below its maximum");
  corner_run_all(chan_pace(), line_pace());
  corner_finish("rx8_corner_saturation");
  require(corner_saturated_ytil > 0 && corner_saturated_keys > 0,
          "rx8_corner_saturation: t was never clamped or no final key saturated");
endtask

// QPSK beside 4096-QAM on 8x4 at 50 dB from dv/tests/cases, with every R
// part of the written rows short of the limits of its word
task automatic test_qam4096_rx8_mixed();
  corner_start("qam4096_rx8_mixed");
  void'(corner_all_8rx("qam4096_rx8_mixed"));
  corner_run_all(chan_pace(), line_pace());
  foreach (corner_packets[n]) begin
    int largest;
    int saturated;
    saturated = corner_r_headroom(n, largest);
    $display("packet %s: largest R part %0d of %0d, %0d saturated", corner_packets[n].name,
             largest, (1 << (BB_R_W - 1)) - 1, saturated);
    require(saturated == 0 && largest > 0, $sformatf(
            "qam4096_rx8_mixed: packet %s has %0d saturated R parts", corner_packets[n].name,
            saturated));
  end
  corner_finish("qam4096_rx8_mixed");
endtask
