// MMSE-regularized QR tests, included in the testbench module

// scaling gains and d^2 at the norm's scale, per modulation code
localparam longint SORT_NORM[MODULATIONS] = '{46341, 20724, 10112, 5026, 2510, 1254};
localparam longint SORT_D2[MODULATIONS] = '{524289, 104855, 24964, 6167, 1538, 384};

typedef logic [BB_STREAMS*BB_ANTENNAS*32-1:0] channel_bits_t;

function automatic bb_packet mmse_packet(input int unsigned n_sc, input int unsigned n_sym,
                                         input int unsigned n_s, input int unsigned mods[BB_STREAMS],
                                         input int unsigned n_rx = 4, input bit mmse = 1'b1,
                                         input real snr_db = -1.0);
  bb_packet p;
  p              = new_packet(n_sc, n_sym, n_s, mods, snr_db, n_rx);
  p.desc.qr_mmse = mmse;
  return p;
endfunction

function automatic string mode_text(input bb_desc_t d);
  string text;
  if (d.qr_mmse) text = "MMSE";
  else text = "zero-forcing";
  return text;
endfunction

// the channel of one subcarrier in the layout of corner_h
function automatic channel_bits_t packet_channel(input bb_packet p, input int unsigned sc);
  channel_bits_t h;
  h = '0;
  for (int col = 0; col < int'(p.n_s); col++)
    for (int ant = 0; ant < int'(p.n_rx); ant++)
      h[32*(BB_ANTENNAS*col+ant)+:32] = {
        16'(p.h_im[p.hidx(sc, ant, col)]), 16'(p.h_re[p.hidx(sc, ant, col)])
      };
  return h;
endfunction

// One real part of a scaled column, a = sat20(round(h gc, 13 + s - e))
function automatic longint scaled_part(input logic [15:0] h, input int unsigned mod,
                                       input bb_desc_t d);
  int unsigned extra;
  int shift;
  longint gc;
  longint a;
  extra = (mod == 5) ? 5 : 0;
  gc    = (longint'(d.g) * SORT_NORM[mod] + (64'sd1 <<< (15 - extra))) >>> (16 - extra);
  shift = 13 + int'(extra) - int'(d.g_exp);
  a     = (longint'($signed(h)) * gc + (64'sd1 <<< (shift - 1))) >>> shift;
  if (a > (64'sd1 <<< 19) - 1) a = (64'sd1 <<< 19) - 1;
  if (a < -(64'sd1 <<< 19)) a = -(64'sd1 <<< 19);
  return a;
endfunction

function automatic longint column_norm(input bb_desc_t d, input channel_bits_t h, input int col);
  longint sum;
  int unsigned mod;
  sum = 0;
  mod = int'(d.mods[col]);
  for (int ant = 0; ant < int'(d.n_rx); ant++) begin
    longint re;
    longint im;
    re = scaled_part(h[32*(BB_ANTENNAS*col+ant)+:16], mod, d);
    im = scaled_part(h[32*(BB_ANTENNAS*col+ant)+16+:16], mod, d);
    sum += re * re + im * im;
  end
  return sum;
endfunction

// ascending key, lower user column first on a tie
function automatic void sort_by_key(input bb_desc_t d, input longint key[BB_STREAMS],
                                    output int perm[BB_STREAMS]);
  for (int k = 0; k < BB_STREAMS; k++) perm[k] = k;
  for (int i = 1; i < int'(d.n_streams); i++)
    for (int j = i; j > 0 && key[perm[j-1]] > key[perm[j]]; j--) begin
      int swap;
      swap      = perm[j];
      perm[j]   = perm[j-1];
      perm[j-1] = swap;
    end
endfunction

// Rows against the rules of the specification, apart from the model: the
// sort key, the sorted modulations, the zero diagonals, and the first
// diagonal, which is the length of the first sorted column of [A; D] and so
// the square root of its key. The CORDIC error of that length stays within
// about 3 LSB, so the bound below leaves room and still tells the modes apart
// where d is large against the column.
longint rule_rows;
longint rule_mmse_rows;
longint rule_zero[BB_STREAMS];
longint rule_mode_seen;
longint rule_first_largest_error;
longint rule_qpsk_zero_over_1024;
longint rule_pair[4];  // QPSK and 16-QAM keys: tie QPSK lower, tie 16-QAM lower, 16-QAM +1, -1
real    rule_smallest_diag;

function automatic void rule_clear();
  rule_rows                = 0;
  rule_mmse_rows           = 0;
  rule_zero                = '{0, 0, 0, 0};
  rule_mode_seen           = 0;
  rule_first_largest_error = 0;
  rule_qpsk_zero_over_1024 = 0;
  rule_pair                = '{0, 0, 0, 0};
  rule_smallest_diag       = 1.0e9;
endfunction

function automatic longint first_diag_bound(input real length);
  return 8 + longint'(length / 4096.0);
endfunction

function automatic void rule_check_row(input string name, input bb_desc_t d,
                                       input channel_bits_t h, input int unsigned sc);
  bb_chan_row_t row;
  longint norm[BB_STREAMS];
  longint key[BB_STREAMS];
  longint other_key[BB_STREAMS];
  int perm[BB_STREAMS];
  int other_perm[BB_STREAMS];
  int n_s;
  string where;
  if (!written_row(d.pkt_id, sc, row)) return;
  n_s   = int'(d.n_streams);
  where = $sformatf("%s: %s packet %0d sc %0d", name, mode_text(d), d.pkt_id, sc);
  for (int j = 0; j < BB_STREAMS; j++) begin
    norm[j]      = 0;
    key[j]       = 0;
    other_key[j] = 0;
    if (j < n_s) begin
      norm[j]      = column_norm(d, h, j);
      key[j]       = norm[j] + (d.qr_mmse ? SORT_D2[d.mods[j]] : 0);
      other_key[j] = norm[j] + (d.qr_mmse ? 0 : SORT_D2[d.mods[j]]);
    end
  end
  sort_by_key(d, key, perm);
  sort_by_key(d, other_key, other_perm);
  rule_rows++;
  if (d.qr_mmse) rule_mmse_rows++;

  // a zero QPSK stream sorted above a 1024-QAM stream
  if (d.qr_mmse)
    for (int k = 1; k < n_s; k++)
      if (d.mods[perm[k]] == BB_QPSK && norm[perm[k]] == 0)
        for (int lower = 0; lower < k; lower++)
          if (d.mods[perm[lower]] == BB_QAM1024 && norm[perm[lower]] != 0) rule_qpsk_zero_over_1024++;

  // a QPSK and a 16-QAM key equal or one apart
  if (d.qr_mmse)
    for (int a = 0; a < n_s; a++)
      for (int b = 0; b < n_s; b++)
        if (d.mods[a] == BB_QPSK && d.mods[b] == BB_QAM16) begin
          if (key[a] == key[b]) rule_pair[(a < b) ? 0 : 1]++;
          else if (key[b] == key[a] + 1) rule_pair[2]++;
          else if (key[b] == key[a] - 1) rule_pair[3]++;
        end

  for (int k = 0; k < n_s; k++) begin
    int r;
    r = int'($signed(row.r_diag[k]));
    if (int'(row.perm[k]) != perm[k]) begin
      fail($sformatf("%s: sorted position %0d holds user %0d, the key gives user %0d (keys %0d %0d %0d %0d)",
                     where, k, row.perm[k], perm[k], key[0], key[1], key[2], key[3]));
      return;
    end
    if (row.mods[k] != d.mods[perm[k]])
      fail($sformatf("%s: sorted modulation %0d is %0d, user %0d has %0d", where, k, row.mods[k],
                     perm[k], d.mods[perm[k]]));
    if (row.zero_diag[k] != (r == 0))
      fail($sformatf("%s: zero_diag[%0d] %b with r_diag %0d", where, k, row.zero_diag[k], r));
    if (d.qr_mmse && norm[perm[k]] == 0) begin
      rule_zero[k]++;
      if (r != 0 || !row.zero_diag[k])
        fail($sformatf("%s: user %0d has a zero column at sorted position %0d but r_diag %0d zero_diag %b",
                       where, perm[k], k, r, row.zero_diag[k]));
    end else if (d.qr_mmse) begin
      if (r <= 0)
        fail($sformatf("%s: r_diag[%0d] %0d for user %0d of norm %0d", where, k, r, perm[k],
                       norm[perm[k]]));
      if (real'(r) < rule_smallest_diag) rule_smallest_diag = real'(r);
    end
  end

  // the first diagonal, unless the column is zero or R saturates
  if (n_s > 0 && norm[perm[0]] != 0) begin
    real length;
    real other;
    longint r;
    longint error;
    length = $sqrt(real'(key[perm[0]]));
    other  = $sqrt(real'(other_key[other_perm[0]]));
    r      = longint'($signed(row.r_diag[0]));
    if (length < real'((1 << (BB_R_W - 1)) - 64)) begin
      error = longint'(real'(r) - length);
      if (error < 0) error = -error;
      if (error > rule_first_largest_error) rule_first_largest_error = error;
      if (error > first_diag_bound(length))
        fail($sformatf("%s: r_diag[0] %0d, the length of user %0d of key %0d is %0.1f", where, r,
                       perm[0], key[perm[0]], length));
      if ((real'(r) - other) > real'(first_diag_bound(other)) ||
          (other - real'(r)) > real'(first_diag_bound(other)))
        rule_mode_seen++;
    end
  end

endfunction

function automatic void rule_check_packet(input string name, input bb_packet p);
  for (int unsigned sc = 0; sc < p.n_sc; sc++)
    rule_check_row(name, p.desc, packet_channel(p, sc), sc);
endfunction

function automatic void rule_check_corner(input string name);
  foreach (corner_packets[n])
    for (int unsigned sc = 0; sc < corner_packets[n].desc.n_sc; sc++)
      rule_check_row(name, corner_packets[n].desc,
                     corner_h[corner_channel_key(corner_packets[n].desc.pkt_id, sc)], sc);
endfunction

task automatic rule_report();
  $display("figures: %0d rows against the sort and diagonal rules, %0d of them MMSE",
           rule_rows, rule_mmse_rows);
  $display("figures: first diagonal within %0d LSB of the length of its column, the mode visible in %0d rows",
           rule_first_largest_error, rule_mode_seen);
  $display("figures: MMSE zero columns at sorted positions 0..3: %0d %0d %0d %0d", rule_zero[0],
           rule_zero[1], rule_zero[2], rule_zero[3]);
  if (rule_smallest_diag < 1.0e9)
    $display("figures: smallest MMSE diagonal of a nonzero column %0d", longint'(rule_smallest_diag));
  if (rule_qpsk_zero_over_1024 > 0)
    $display("figures: %0d zero QPSK streams sorted above a 1024-QAM stream",
             rule_qpsk_zero_over_1024);
  if (rule_pair.sum() > 0)
    $display("figures: QPSK and 16-QAM keys tied with QPSK lower %0d, with 16-QAM lower %0d, 16-QAM one above %0d, one below %0d",
             rule_pair[0], rule_pair[1], rule_pair[2], rule_pair[3]);
  require(rule_rows > 0, "no row was held to the sort and diagonal rules");
endtask

// every packet detected whole
task automatic require_all_ready(input string name, input bb_packet packets[$]);
  foreach (packets[n])
    require(sb.ready_of(packets[n].id()) == packets[n].n_sc * packets[n].n_sym, $sformatf(
            "%s: %s %s packet %0d, modulations%s, %0d of %0d vectors ready", name,
            shape_text(packets[n]), mode_text(packets[n].desc), packets[n].id(),
            mods_text(packets[n]), sb.ready_of(packets[n].id()),
            packets[n].n_sc * packets[n].n_sym));
  expect_no_not_ready(name);
endtask

// 4x1 to 8x4 in MMSE mode with one modulation on every stream, each of the
// six, then two multi-user packets a shape with mixed modulations
task automatic test_mmse_shapes();
  bb_packet packets[$];
  int unsigned n_sc;
  longint vectors;
  n_sc    = arg("NSC", 4);
  vectors = 0;
  cover_declare_shapes();
  layout_start();
  rule_clear();
  for (int unsigned n_rx = 4; n_rx <= 8; n_rx += 4)
    for (int unsigned n_s = 1; n_s <= BB_STREAMS; n_s++) begin
      for (int unsigned m = 0; m < MODULATIONS; m++)
        packets.push_back(mmse_packet(n_sc, 1, n_s, '{m, m, m, m}, n_rx));
      for (int unsigned v = 0; v < 2 && n_s > 1; v++) begin
        int unsigned mods[BB_STREAMS];
        for (int j = 0; j < BB_STREAMS; j++) mods[j] = (3 * v + 2 * j + 1) % MODULATIONS;
        packets.push_back(mmse_packet(n_sc, 1, n_s, mods, n_rx));
      end
    end
  foreach (packets[n]) begin
    send_packet_4096(packets[n], settings_word(n % 2, (n / 2) % 2, 2, 127, 2), 1);
    vectors += packets[n].n_sc;
  end
  drain();
  foreach (packets[n])
    if (sb.ready_of(packets[n].id()) == n_sc) begin
      for (int j = 0; j < int'(packets[n].n_s); j++)
        cover_shape(packets[n].n_s, packets[n].mods[j], packets[n].n_rx);
      cover_qr_mode(packets[n].n_s, packets[n].n_rx, 1'b1);
    end
  require_all_ready("mmse_shapes", packets);
  foreach (packets[n]) rule_check_packet("mmse_shapes", packets[n]);
  rule_report();
  layout_finish("mmse_shapes", vectors);
endtask

// Zero-forcing and MMSE packets back to back, the channel of each going in
// while the one before is detected. The banks alternate, so each bank holds
// each mode, and the row writes show which bank each packet took.
task automatic test_mmse_alternate();
  int unsigned antennas[8] = '{8, 4, 8, 4, 4, 8, 4, 8};
  int unsigned streams[8] = '{4, 3, 2, 4, 1, 3, 2, 4};
  bit modes[8] = '{0, 1, 1, 0, 0, 1, 1, 0};
  bb_packet packets[$];
  longint data_start[8];
  longint last_beat[8];
  bit held[2][2];
  int unsigned n_sc;
  int k;
  n_sc = arg("NSC", 24);
  cover_declare_shapes();
  rule_clear();
  foreach (modes[n]) begin
    int unsigned mods[BB_STREAMS];
    random_mods(streams[n], mods);
    packets.push_back(mmse_packet(n_sc, 2, streams[n], mods, antennas[n], modes[n]));
    $display("packet %0d: %s %s, modulations%s", packets[n].id(), shape_text(packets[n]),
             mode_text(packets[n].desc), mods_text(packets[n]));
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
  require_all_ready("mmse_alternate", packets);
  held = '{'{0, 0}, '{0, 0}};
  foreach (packets[n]) begin
    int key;
    key = row_key(packets[n].id(), 0);
    if (written_bank.exists(key)) held[written_bank[key]][modes[n]] = 1'b1;
    if (n > 0)
      require(last_beat[n] > first_vector_cycle[2*(n-1)], $sformatf(
              "mmse_alternate: the channel of packet %0d did not overlap the data before it",
              packets[n].id()));
    rule_check_packet("mmse_alternate", packets[n]);
    if (sb.ready_of(packets[n].id()) == n_sc * packets[n].n_sym)
      cover_qr_mode(packets[n].n_s, packets[n].n_rx, modes[n]);
  end
  $display("figures: bank 0 held zero-forcing %b MMSE %b, bank 1 zero-forcing %b MMSE %b",
           held[0][0], held[0][1], held[1][0], held[1][1]);
  require(held[0][0] && held[0][1] && held[1][0] && held[1][1],
          "mmse_alternate: a bank did not hold both modes");
  rule_report();
endtask

// MMSE packets of dv/tests/cases with a zero column at each sorted position,
// among them a zero QPSK stream above weak 1024-QAM streams
task automatic test_mmse_zero_column();
  corner_start("mmse_zero_column");
  rule_clear();
  corner_run_all(chan_pace(), line_pace());
  corner_finish("mmse_zero_column");
  rule_check_corner("mmse_zero_column");
  rule_report();
  for (int k = 0; k < BB_STREAMS; k++)
    require(rule_zero[k] > 0 && corner_zero_diag[k] > 0, $sformatf(
            "mmse_zero_column: no zero stream at sorted position %0d", k));
  require(rule_qpsk_zero_over_1024 > 0,
          "mmse_zero_column: no zero QPSK stream sorted above a 1024-QAM stream");
endtask

// QPSK and 16-QAM columns whose MMSE keys tie exactly or differ by one LSB
// either way, with either user lower, and one zero-forcing packet on the
// same construction
task automatic test_mmse_ties();
  corner_start("mmse_ties");
  rule_clear();
  corner_run_all(chan_pace(), line_pace());
  corner_finish("mmse_ties");
  rule_check_corner("mmse_ties");
  rule_report();
  require(rule_pair[0] > 0 && rule_pair[1] > 0 && rule_pair[2] > 0 && rule_pair[3] > 0,
          "mmse_ties: a tie or a key one apart is missing");
  require(rule_rows > rule_mmse_rows, "mmse_ties: no zero-forcing packet");
endtask

// rank-deficient 4x4 and 8x4 MMSE channels, every diagonal positive
task automatic test_mmse_rank_deficient();
  corner_start("mmse_rank_deficient");
  rule_clear();
  foreach (corner_packets[n])
    require(corner_packets[n].desc.qr_mmse && corner_packets[n].desc.n_streams == 4,
            $sformatf("mmse_rank_deficient: packet %s is not a 4-stream MMSE packet",
                      corner_packets[n].name));
  corner_run_all(chan_pace(), line_pace());
  corner_finish("mmse_rank_deficient");
  rule_check_corner("mmse_rank_deficient");
  rule_report();
  for (int k = 0; k < BB_STREAMS; k++)
    require(corner_zero_diag[k] == 0 && rule_zero[k] == 0, $sformatf(
            "mmse_rank_deficient: a zero diagonal at sorted position %0d", k));
  require(rule_mmse_rows == rule_rows && rule_smallest_diag > 0.0,
          "mmse_rank_deficient: not every row had positive diagonals");
endtask

// Full-scale channel columns and vectors at g = 0xFFFF, exponent 7, in MMSE
// mode. In the 4096-QAM packets the full-scale column moves from subcarrier
// to subcarrier and is strictly the largest, and every key carries the same
// d^2, so it must sort last. The mixed packet is full scale everywhere.
task automatic test_mmse_saturation();
  int unsigned streams[3] = '{4, 4, 3};
  int unsigned antennas[3] = '{4, 8, 8};
  int unsigned mods[3][BB_STREAMS] = '{'{5, 5, 5, 5}, '{5, 5, 5, 5}, '{0, 4, 1, 0}};
  bb_packet packets[3];
  bb_beat q[$];
  int unsigned n_sc;
  int strongest;
  n_sc      = arg("NSC", 8);
  strongest = 0;
  corner_begin();
  rule_clear();
  foreach (packets[n]) begin
    logic [31:0] settings;
    packets[n] = mmse_packet(n_sc, 2, streams[n], mods[n], antennas[n]);
    packets[n].set_noise(65535.0 * 128.0 / 256.0, 7);
    require(packets[n].desc.g == 16'hFFFF && packets[n].desc.g_exp == 3'd7,
            "mmse_saturation: g not at its largest");
    for (int unsigned sc = 0; sc < n_sc; sc++) begin
      if (n < 2) full_scale_column(packets[n], sc, sc % streams[n]);
      else for (int unsigned col = 0; col < streams[n]; col++) full_scale_column(packets[n], sc, col);
    end
    plain_vectors(packets[n], q);
    foreach (q[v])
      for (int i = 0; i < BB_ANTENNAS; i++) q[v].data[32*i+:32] = {16'(full_scale()), 16'(full_scale())};
    settings = settings_word(n % 2, 0, 2, 127, 2);
    corner_adopt(packets[n], settings, q);
    send_with_vectors(packets[n], settings, q, chan_pace());
  end
  drain();
  for (int n = 0; n < 2; n++)
    for (int unsigned sc = 0; sc < n_sc; sc++) begin
      bb_chan_row_t row;
      row = packet_row(packets[n], sc);
      if (row.perm[streams[n]-1] == 2'(sc % streams[n])) strongest++;
      else
        fail($sformatf("mmse_saturation: packet %0d sc %0d: full-scale column %0d at sorted position %0d",
                       packets[n].id(), sc, sc % streams[n], row.perm[streams[n]-1]));
    end
  $display("figures: %0d rows with the full-scale column sorted last", strongest);
  corner_finish("mmse_saturation");
  foreach (packets[n]) rule_check_packet("mmse_saturation", packets[n]);
  rule_report();
  require(corner_saturated_ytil > 0, "mmse_saturation: t was never clamped");
endtask

// Channel beat cycles of the packet under measurement, for the time from a
// subcarrier's last beat to its row write
longint mmse_beat_cycles[$];
bit     mmse_beats_on;

always @(negedge clk)
  if (mmse_beats_on && !in_reset && chan_tvalid && chan_tready) mmse_beat_cycles.push_back(cyc);

// Row write cycle less the cycle of the subcarrier's last channel beat, over
// the packet, or -1 if a row is missing
task automatic row_delays(input bb_packet p, output longint smallest, output longint largest);
  int unsigned per_sc;
  per_sc   = p.n_s * p.groups();
  smallest = -1;
  largest  = -1;
  if (mmse_beat_cycles.size() != p.chan_total()) begin
    fail($sformatf("%s packet %0d: %0d channel beats seen, %0d sent", shape_text(p), p.id(),
                   mmse_beat_cycles.size(), p.chan_total()));
    return;
  end
  for (int unsigned sc = 0; sc < p.n_sc; sc++) begin
    longint delay;
    if (!written_cycle.exists(row_key(p.id(), sc))) begin
      fail($sformatf("%s packet %0d: no row seen for sc %0d", shape_text(p), p.id(), sc));
      return;
    end
    delay = written_cycle[row_key(p.id(), sc)] - mmse_beat_cycles[(sc+1)*per_sc-1];
    if (smallest < 0 || delay < smallest) smallest = delay;
    if (delay > largest) largest = delay;
  end
endtask

// One packet at full rate with its data exactly 2 N + 200 cycles after the
// last channel beat. Where the QR never holds the channel off (two beats or
// more a matrix), the row of every subcarrier must follow its last beat by
// the same number of cycles.
task automatic qr_time_packet(input string name, input bb_packet p, output longint delay);
  int k;
  int first_count;
  int first_index;
  longint first_beat_cycle;
  longint last_beat;
  longint start;
  longint smallest;
  longint largest;
  push_packet(p);
  k           = chan_tlast_cycles.size();
  first_index = chan_first_cycles.size();
  mmse_beat_cycles.delete();
  mmse_beats_on = 1'b1;
  queue_chan(p, full_rate());
  wait_chan_last(k, last_beat);
  mmse_beats_on    = 1'b0;
  first_beat_cycle = chan_first_cycles[first_index];
  start            = qr_ready_cycle(p, last_beat);
  first_count      = first_vector_cycle.size();
  queue_symbols(p, 0, 1, full_rate(), start);
  drain();
  row_delays(p, smallest, largest);
  delay = (smallest == largest) ? smallest : -1;
  $display("%s %s, %0d subcarriers: channel took %0d cycles for %0d beats, data at +%0d, row after the last beat of its subcarrier by %0d to %0d cycles",
           shape_text(p), mode_text(p.desc), p.n_sc, last_beat - first_beat_cycle + 1,
           p.chan_total(), first_vector_cycle[first_count] - last_beat, smallest, largest);
  require(first_vector_cycle[first_count] == start, $sformatf(
          "%s: first vector accepted at %0d, not %0d", name, first_vector_cycle[first_count],
          start));
  require(sb.not_ready_of(p.id()) == 0 && sb.ready_of(p.id()) == p.n_sc, $sformatf(
          "%s %s N %0d: %0d not ready, %0d ready", name, shape_text(p), p.n_sc,
          sb.not_ready_of(p.id()), sb.ready_of(p.id())));
  if (p.n_s * p.groups() >= 2) begin
    require(last_beat - first_beat_cycle + 1 == p.chan_total(), $sformatf(
            "%s: %s channel of %0d beats took %0d cycles", name, shape_text(p), p.chan_total(),
            last_beat - first_beat_cycle + 1));
    require(smallest == largest, $sformatf(
            "%s: %s %s rows follow their last channel beat by %0d to %0d cycles", name,
            shape_text(p), mode_text(p.desc), smallest, largest));
  end else if (p.n_sc > 2) begin
    require(last_beat - first_beat_cycle + 1 >= 2 * p.n_sc - 4, $sformatf(
            "%s: 4x1 channel taken faster than one beat every second cycle", name));
  end
endtask

// the QR time at N = 1 and N = 4096 for 4x1, 4x4, 8x1 and 8x4 in MMSE mode,
// then 8x4 in zero-forcing mode, which must take the same time
task automatic test_mmse_qr_time();
  int unsigned sizes[2];
  int unsigned antennas[4] = '{4, 4, 8, 8};
  int unsigned streams[4] = '{1, 4, 1, 4};
  longint delay;
  longint mmse_8x4;
  longint zf_8x4;
  sizes    = '{1, arg("NSC", 4096)};
  mmse_8x4 = -1;
  zf_8x4   = -1;
  rule_clear();
  foreach (sizes[z])
    foreach (antennas[s]) begin
      bb_packet p;
      p = mmse_packet(sizes[z], 1, streams[s], '{5, 0, 3, 1}, antennas[s]);
      qr_time_packet("mmse_qr_time", p, delay);
      if (antennas[s] == 8 && streams[s] == 4 && z == 1) mmse_8x4 = delay;
      rule_check_packet("mmse_qr_time", p);
    end
  begin
    bb_packet p;
    p = mmse_packet(arg("NSC_ZF", 64), 1, 4, '{5, 0, 3, 1}, 8, 1'b0);
    qr_time_packet("mmse_qr_time", p, zf_8x4);
    rule_check_packet("mmse_qr_time", p);
  end
  $display("figures: 8x4 rows follow their last beat by %0d cycles in MMSE mode, %0d in zero-forcing mode",
           mmse_8x4, zf_8x4);
  require(mmse_8x4 > 0 && mmse_8x4 == zf_8x4,
          "mmse_qr_time: the QR takes a different time in the two modes");
  rule_report();
endtask

// 4096 subcarriers of 8x4 MMSE at one vector per clock, then 4x1 MMSE,
// every vector at L
task automatic test_mmse_full_rate_8x4();
  bb_packet dense;
  bb_packet sparse;
  int unsigned mods[BB_STREAMS];
  longint start;
  longint dense_min;
  longint dense_max;
  int first;
  int unsigned n_sc;
  n_sc = arg("NSC", 4096);
  rule_clear();
  random_mods(4, mods);
  dense = mmse_packet(n_sc, 1, 4, mods, 8);
  run_packet(dense, full_rate(), full_rate(), start);
  drain();
  dense_min = sb.latency_min;
  dense_max = sb.latency_max;
  first     = first_vector_cycle.size();
  sparse    = mmse_packet(arg("NSC_4X1", 256), 1, 1, '{3, 0, 0, 0});
  run_packet(sparse, full_rate(), full_rate(), start);
  drain();
  $display("8x4 MMSE: %0d vectors, latency min %0d max %0d; with 4x1 MMSE min %0d max %0d; L %0d",
           n_sc, dense_min, dense_max, sb.latency_min, sb.latency_max, LATENCY);
  require(rx_tlast_cycles.size() == 2 && rx_tlast_cycles[0] - first_vector_cycle[0] == n_sc - 1 &&
              rx_tlast_cycles[1] - first_vector_cycle[first] == sparse.n_sc - 1,
          "mmse_full_rate_8x4: the data input did not take one vector per clock");
  require(dense_min == LATENCY && dense_max == LATENCY,
          "mmse_full_rate_8x4: not every 8x4 vector came out at L");
  require(sb.latency_min == LATENCY && sb.latency_max == LATENCY,
          "mmse_full_rate_8x4: not every 4x1 vector came out at L");
  require(sb.ready_of(dense.id()) == n_sc && sb.ready_of(sparse.id()) == sparse.n_sc,
          "mmse_full_rate_8x4: not every vector came out ready");
  expect_no_not_ready("mmse_full_rate_8x4");
  rule_check_packet("mmse_full_rate_8x4", dense);
  rule_check_packet("mmse_full_rate_8x4", sparse);
  rule_report();
endtask

// A reset in the data of an MMSE packet with the sources running, the next
// MMSE packet pushed in the first cycle after. Then a reset while an MMSE
// channel is in the QR, and a zero-forcing and an MMSE packet after it.
task automatic test_mmse_reset_mid_packet();
  bb_packet a;
  bb_packet b;
  bb_packet cut;
  bb_packet after[2];
  longint start;
  longint t;
  longint beats_before;
  int k;
  int unsigned n_sc;
  n_sc = arg("NSC", 32);
  rule_clear();

  // reset while packet a's data runs
  a = mmse_packet(n_sc, 4, 4, '{1, 0, 2, 4}, 8);
  b = mmse_packet(n_sc, 2, 3, '{0, 1, 5, 0}, 8);
  run_packet(a, chan_pace(), full_rate(), start);
  apb_check(REG_DESC_NRX, nrx_word(a.desc), "mmse_reset_mid_packet: DESC_NRX before the reset");
  wait_until_cycle(start + n_sc + n_sc / 2);
  do_reset(3);
  k = chan_tlast_cycles.size();
  queue_chan(b, full_rate());
  do @(negedge clk); while (next_cycle != 0);
  push_packet(b);
  apb_check(REG_QUEUE_STATUS, 32'd1, "mmse_reset_mid_packet: QUEUE_STATUS after one push");
  wait_chan_last(k, t);
  queue_symbols(b, 0, b.n_sym, full_rate(), qr_ready_cycle(b, t));
  drain();
  require(sb.ready_of(b.id()) == n_sc * b.n_sym && sb.not_ready_of(b.id()) == 0,
          "mmse_reset_mid_packet: the packet after the first reset is not complete and ready");
  rule_check_packet("mmse_reset_mid_packet", b);

  // reset with half of an MMSE channel taken, so its rows are in the QR
  cut = mmse_packet(n_sc, 1, 4, '{0, 0, 1, 1}, 8);
  push_packet(cut);
  beats_before = chan_beats;
  queue_chan(cut, full_rate());
  do @(negedge clk); while (chan_beats < beats_before + cut.chan_total() / 2);
  do_reset(2);
  apb_check(REG_DESC_NRX, 32'(BB_NRX_4), "mmse_reset_mid_packet: DESC_NRX after the reset");
  for (int n = 0; n < int'(cut.chan_total()) + 20 && !u_chan_src.idle(); n++) @(negedge clk);
  wait_cycles(4);
  require(u_chan_src.idle(), "mmse_reset_mid_packet: the rest of the cut channel was not dropped");
  after[0] = mmse_packet(n_sc, 2, 4, '{2, 1, 0, 3}, 8, 1'b0);
  after[1] = mmse_packet(n_sc, 2, 2, '{0, 1, 0, 0}, 4);
  foreach (after[n]) run_packet(after[n], chan_pace(), line_pace(), start);
  drain();
  foreach (after[n])
    require(sb.ready_of(after[n].id()) == n_sc * after[n].n_sym &&
                sb.not_ready_of(after[n].id()) == 0, $sformatf(
            "mmse_reset_mid_packet: %s packet %0d after the second reset is not complete and ready",
            mode_text(after[n].desc), after[n].id()));
  foreach (after[n]) rule_check_packet("mmse_reset_mid_packet", after[n]);
  rule_report();
endtask

// flagged passes at 8x4 MMSE: ordinary and contrary a-priori beats, both LLR modes
task automatic test_mmse_apriori_8x4();
  int unsigned mods[4][BB_STREAMS] = '{'{1, 1, 1, 1}, '{5, 0, 3, 2}, '{2, 4, 1, 0}, '{0, 5, 5, 0}};
  bb_packet packets[$];
  int unsigned n_sc;
  longint flagged;
  longint vectors;
  n_sc    = arg("NSC", 8);
  flagged = 0;
  vectors = 0;
  layout_start();
  rule_clear();
  for (int variant = 0; variant < 4; variant++) begin
    bb_packet p;
    bit contrary;
    bit extrinsic;
    contrary  = (variant >= 2);
    extrinsic = variant[0];
    p         = mmse_packet(n_sc, 3, 4, mods[variant], 8);
    $display("packet %0d: 8x4 MMSE, modulations%s, %s prior, %s LLRs", p.id(), mods_text(p),
             contrary ? "contrary" : "ordinary", extrinsic ? "extrinsic" : "a-posteriori");
    send_packet_4096(p, settings_word(0, extrinsic, 2, 127, contrary ? 7 : 2), 1, 2, contrary,
                     variant[0]);
    flagged += 2 * p.n_sc;
    vectors += p.n_sc * p.n_sym;
    packets.push_back(p);
    drain();
  end
  $display("a-priori used %0d, a-priori error %0d, prior beats taken %0d", sb.apriori_used_out,
           sb.apriori_err_out, prior_beats);
  require(sb.apriori_used_out == flagged && sb.apriori_err_out == 0 && prior_beats == flagged,
          "mmse_apriori_8x4: not every flagged vector was joined with its beat");
  expect_count(BB_EV_APRIORI_ERROR, 0);
  require_all_ready("mmse_apriori_8x4", packets);
  layout_finish("mmse_apriori_8x4", vectors);
  foreach (packets[n]) rule_check_packet("mmse_apriori_8x4", packets[n]);
  rule_report();
endtask

// The QR mode bit of DESC_NRX: it reads back alone and beside N_rx, is held
// across pushes like N_rx, goes with a refused N_rx code, and decides each
// packet's mode. The QPSK packets are at 3 dB, where d moves the first
// diagonal by far more than the CORDIC error, so the rows show the mode.
task automatic test_mmse_desc_bit();
  logic [31:0] patterns[5] = '{32'h0000_0108, 32'hFFFF_FFFF, 32'h0000_0100, 32'hFFFF_FEFF, 32'h0000_0004};
  bb_packet packets[$];
  bb_desc_t bad;
  bit accepted;
  longint start;
  int k;
  longint t;
  rule_clear();
  apb_check(REG_DESC_NRX, 32'(BB_NRX_4), "mmse_desc_bit: DESC_NRX after reset");
  foreach (patterns[n]) begin
    apb_write(REG_DESC_NRX, patterns[n]);
    apb_check(REG_DESC_NRX, patterns[n] & 32'h0000_010F, $sformatf(
              "mmse_desc_bit: DESC_NRX after writing %h", patterns[n]));
  end

  // two MMSE packets from one write of the mode bit, then zero-forcing ones
  packets.push_back(mmse_packet(8, 1, 2, '{0, 0, 0, 0}, 8, 1'b1, 3.0));
  packets.push_back(mmse_packet(8, 1, 3, '{0, 0, 0, 0}, 8, 1'b1, 3.0));
  packets.push_back(mmse_packet(8, 1, 2, '{0, 0, 0, 0}, 8, 1'b0, 3.0));
  packets.push_back(mmse_packet(8, 1, 4, '{0, 0, 0, 0}, 4, 1'b0, 3.0));
  packets.push_back(mmse_packet(8, 1, 4, '{0, 0, 0, 0}, 4, 1'b1, 3.0));
  foreach (packets[n]) begin
    push_packet(packets[n]);
    apb_check(REG_DESC_NRX, nrx_word(packets[n].desc), $sformatf(
              "mmse_desc_bit: DESC_NRX after pushing packet %0d", packets[n].id()));
    if (n == 1) begin
      // the mode bit with a refused antenna count
      bad      = packets[n].desc;
      bad.n_rx = 4'd0;
      push_desc(bad, accepted);
      require(!accepted, "mmse_desc_bit: the model took N_rx 0 in MMSE mode");
      apb_check(REG_DESC_NRX, 32'h0000_0100, "mmse_desc_bit: DESC_NRX with N_rx 0 and MMSE");
    end
    k = chan_tlast_cycles.size();
    queue_chan(packets[n], chan_pace());
    wait_chan_last(k, t);
    queue_symbols(packets[n], 0, 1, line_pace(), qr_ready_cycle(packets[n], t));
  end
  drain();
  expect_count(BB_EV_DESC_INVALID, 1);
  require_all_ready("mmse_desc_bit", packets);
  foreach (packets[n]) rule_check_packet("mmse_desc_bit", packets[n]);
  rule_report();
  require(rule_mode_seen * 2 >= rule_rows, $sformatf(
          "mmse_desc_bit: the first diagonal shows the mode in only %0d of %0d rows",
          rule_mode_seen, rule_rows));
endtask
