// 4096-QAM and noise-scale exponent tests, included in the testbench module

// descriptors of the packets whose slot layout is checked, by packet id
bb_desc_t layout_desc[int];
longint   layout_checked;

function automatic void layout_expect(input bb_packet p);
  layout_desc[p.id()] = p.desc;
endfunction

// Slots that no bit of a present stream owns must be zero on every detected
// vector, whatever the modulation, the LLR mode or the a-priori input.
function automatic void layout_check(input logic [BB_LLR_BITS-1:0] data, input bb_llr_user_t user);
  bb_desc_t d;
  if (!layout_desc.exists(int'(user.pkt_id))) return;
  d = layout_desc[int'(user.pkt_id)];
  layout_checked++;
  for (int u = 0; u < BB_STREAMS; u++) begin
    int unsigned used;
    used = (u < int'(d.n_streams)) ? 2 * int'(bb_bits_per_axis(d.mods[u])) : 0;
    for (int unsigned b = used; b < BB_SLOTS_PER_STREAM; b++)
      if (data[8*(BB_SLOTS_PER_STREAM*u+int'(b))+:8] !== 8'h00)
        fail($sformatf("layout: pkt %0d sym %0d sc %0d slot %0d is %h, stream %0d uses %0d slots",
                       user.pkt_id, user.symbol, user.subcarrier,
                       BB_SLOTS_PER_STREAM * u + int'(b),
                       data[8*(BB_SLOTS_PER_STREAM*u+int'(b))+:8], u, used));
  end
endfunction

task automatic layout_watch();
  forever begin
    @(negedge clk);
    if (!in_reset && llr_tvalid && llr_tready) begin
      bb_llr_user_t user;
      user = bb_llr_user_t'(llr_tuser);
      if (!user.flags.marker && !user.flags.not_ready && !user.flags.index_err)
        layout_check(llr_tdata, user);
    end
  end
endtask

task automatic layout_start();
  layout_desc.delete();
  layout_checked = 0;
  fork
    layout_watch();
  join_none
endtask

task automatic layout_finish(input string name, input longint expected);
  $display("figures: slot layout checked on %0d vectors", layout_checked);
  require(layout_checked == expected, $sformatf(
          "%s: slot layout checked on %0d vectors, expected %0d", name, layout_checked, expected));
endtask

// One packet: settings, descriptor and channel, then the plain symbols at
// the end of the QR time. With passes set, that many flagged symbols follow,
// each repeating a plain one, with their a-priori beats.
task automatic send_packet_4096(input bb_packet p, input logic [31:0] settings,
                                input int unsigned plain, input int unsigned passes = 0,
                                input bit contrary = 1'b0, input bit junk = 1'b0);
  int k;
  longint t;
  write_settings(settings);
  push_packet(p);
  layout_expect(p);
  k = chan_tlast_cycles.size();
  queue_chan(p, chan_pace());
  wait_chan_last(k, t);
  queue_symbols(p, 0, plain, line_pace(), qr_ready_cycle(p, t));
  if (passes == 0) return;
  queue_symbols(p, plain, passes, line_pace(), -1, 1'b1, 0);
  for (int unsigned s = 0; s < passes; s++)
    for (int unsigned sc = 0; sc < p.n_sc; sc++) begin
      bb_beat b;
      b     = p.prior_beat(rng, plain + s, s, sc, contrary, junk);
      b.gap = rng.range(0, 3);
      u_prior_src.push(b);
    end
endtask

function automatic string mods_text(input bb_packet p);
  string text;
  text = "";
  for (int j = 0; j < int'(p.n_s); j++) text = {text, $sformatf(" %0d", p.mods[j])};
  return text;
endfunction

// 4096-QAM on every stream at 4x1 to 4x4, both norms
task automatic test_qam4096_shapes();
  int unsigned n_sc;
  longint vectors;
  n_sc    = arg("NSC", 16);
  vectors = 0;
  layout_start();
  for (int unsigned n_s = 1; n_s <= BB_STREAMS; n_s++) begin
    bb_packet p;
    p = new_packet(n_sc, 2, n_s, '{5, 5, 5, 5});
    $display("packet %0d: 4x%0d 4096-QAM, g %h exponent %0d", p.id(), n_s, p.desc.g,
             p.desc.g_exp);
    send_packet_4096(p, settings_word(n_s % 2 == 0, 0, 2, 127, 2), 2);
    vectors += p.n_sc * p.n_sym;
    drain();
    require(sb.ready_of(p.id()) == p.n_sc * p.n_sym, $sformatf(
            "qam4096_shapes: 4x%0d packet not all ready", n_s));
  end
  expect_no_not_ready("qam4096_shapes");
  layout_finish("qam4096_shapes", vectors);
endtask

// the row the block wrote for one subcarrier of a bench packet
function automatic bb_chan_row_t packet_row(input bb_packet p, input int unsigned sc);
  bb_chan_row_t row;
  void'(written_row(p.id(), sc, row));
  return row;
endfunction

// R of every subcarrier as the block wrote it, against the range of its words
function automatic int r_headroom(input bb_packet p, output int largest);
  int saturated;
  saturated = 0;
  largest   = 0;
  for (int unsigned sc = 0; sc < p.n_sc; sc++) begin
    bb_chan_row_t row;
    int parts[$];
    row = packet_row(p, sc);
    for (int k = 0; k < int'(p.n_s); k++) parts.push_back(int'($signed(row.r_diag[k])));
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
  end
  return saturated;
endfunction

// Multi-user 4x4 packets of QPSK and 4096-QAM users at the top of the
// 4096-QAM accuracy range: 1/sigma = 1000, coded as 250.0 (64000) x 2^2, and
// the 50 dB point, a received SNR over the four streams at the bench's
// channel level, which needs exponent 3.
task automatic test_qam4096_multiuser();
  bb_packet packets[2];
  int unsigned mods[2][BB_STREAMS] = '{'{5, 0, 5, 0}, '{0, 5, 5, 0}};
  real scales[2];
  int unsigned n_sc;
  longint vectors;
  n_sc      = arg("NSC", 48);
  vectors   = 0;
  scales[0] = 1000.0;
  scales[1] = 1.0 / (2.0 * 0.12 * $pow(10.0, -50.0 / 20.0));
  layout_start();
  foreach (packets[n]) begin
    packets[n] = new_packet(n_sc, 2, 4, mods[n]);
    packets[n].set_noise(scales[n]);
    if (n == 0)
      require(packets[n].desc.g == 16'd64000 && packets[n].desc.g_exp == 3'd2,
              "qam4096_multiuser: 1/sigma = 1000 not coded as 64000 x 2^2");
    else
      require(packets[n].desc.g_exp == 3'd3, "qam4096_multiuser: the 50 dB point not at exponent 3");
    send_packet_4096(packets[n], settings_word(n, 0, 2, 127, 2), 2);
    vectors += packets[n].n_sc * packets[n].n_sym;
  end
  drain();

  // R headroom on the rows as written
  foreach (packets[n]) begin
    int largest;
    int saturated;
    saturated = r_headroom(packets[n], largest);
    $display("packet %0d: modulations%s, g %0d x 2^%0d (1/sigma %0.1f), largest R part %0d of %0d, %0d saturated",
             packets[n].id(), mods_text(packets[n]), packets[n].desc.g, packets[n].desc.g_exp,
             1.0 / packets[n].sigma, largest, (1 << (BB_R_W - 1)) - 1, saturated);
    require(saturated == 0 && largest > 0, $sformatf(
            "qam4096_multiuser: packet %0d has %0d saturated R entries, the largest part %0d",
            packets[n].id(), saturated, largest));
  end
  foreach (packets[n])
    require(sb.ready_of(packets[n].id()) == packets[n].n_sc * packets[n].n_sym,
            $sformatf("qam4096_multiuser: packet %0d not all ready", packets[n].id()));
  expect_no_not_ready("qam4096_multiuser");
  layout_finish("qam4096_multiuser", vectors);
endtask

// 4096 subcarriers of 4x4 4096-QAM at one vector per clock, then a QPSK
// packet, every vector at the same L
task automatic test_full_rate_qam4096();
  bb_packet dense;
  bb_packet sparse;
  longint start;
  int first;
  int unsigned n_sc;
  n_sc  = arg("NSC", 4096);
  dense = new_packet(n_sc, 1, 4, '{5, 5, 5, 5});
  run_packet(dense, full_rate(), full_rate(), start);
  drain();
  first  = first_vector_cycle.size();
  sparse = new_packet(arg("NSC_QPSK", 256), 1, 4, '{0, 0, 0, 0});
  run_packet(sparse, full_rate(), full_rate(), start);
  drain();
  $display("latency over %0d vectors: min %0d max %0d, L %0d", sb.data_out, sb.latency_min,
           sb.latency_max, LATENCY);
  require(rx_tlast_cycles.size() == 2 && rx_tlast_cycles[0] - first_vector_cycle[0] == n_sc - 1 &&
              rx_tlast_cycles[1] - first_vector_cycle[first] == sparse.n_sc - 1,
          "full_rate_qam4096: the data input did not take one vector per clock");
  require(sb.latency_min == LATENCY && sb.latency_max == LATENCY && LATENCY <= 160,
          "full_rate_qam4096: not every vector came out at L, or L is over 160 cycles");
  require(sb.ready_of(dense.id()) == n_sc && sb.ready_of(sparse.id()) == sparse.n_sc,
          "full_rate_qam4096: not every vector came out ready");
  expect_no_not_ready("full_rate_qam4096");
endtask

// Flagged passes at 4096-QAM: ordinary a-priori beats, then strong contrary
// ones, in both LLR modes. Odd variants fill the slots no present bit owns.
task automatic test_qam4096_apriori();
  int unsigned mods[4][BB_STREAMS] = '{'{5, 5, 5, 5}, '{5, 1, 5, 3}, '{5, 0, 0, 0}, '{2, 5, 4, 0}};
  int unsigned streams[4] = '{4, 4, 1, 3};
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
    p         = new_packet(n_sc, 2, streams[variant], mods[variant]);
    $display("packet %0d: modulations%s, %s prior, %s LLRs", p.id(), mods_text(p),
             contrary ? "contrary" : "ordinary", extrinsic ? "extrinsic" : "a-posteriori");
    send_packet_4096(p, settings_word(0, extrinsic, 2, 127, contrary ? 7 : 2), 1, 1, contrary,
                     variant[0]);
    flagged += p.n_sc;
    vectors += p.n_sc * p.n_sym;
    drain();
  end
  $display("a-priori used %0d, a-priori error %0d, prior beats taken %0d", sb.apriori_used_out,
           sb.apriori_err_out, prior_beats);
  require(sb.apriori_used_out == flagged && sb.apriori_err_out == 0 && prior_beats == flagged,
          "qam4096_apriori: not every flagged vector was joined with its beat");
  expect_count(BB_EV_APRIORI_ERROR, 0);
  expect_no_not_ready("qam4096_apriori");
  layout_finish("qam4096_apriori", vectors);
endtask

// g at 0xFFFF with exponent 7, so 1/sigma is 32767.5
task automatic test_g_max();
  int unsigned mods[3][BB_STREAMS] = '{'{5, 5, 5, 5}, '{0, 2, 4, 5}, '{5, 0, 0, 0}};
  int unsigned streams[3] = '{4, 4, 1};
  int unsigned n_sc;
  longint vectors;
  n_sc    = arg("NSC", 16);
  vectors = 0;
  layout_start();
  foreach (mods[n]) begin
    bb_packet p;
    p = new_packet(n_sc, 2, streams[n], mods[n]);
    p.set_noise(65535.0 * 128.0 / 256.0, 7);
    require(p.desc.g == 16'hFFFF && p.desc.g_exp == 3'd7, "g_max: noise scale not 0xFFFF x 2^7");
    $display("packet %0d: modulations%s, g %h exponent %0d", p.id(), mods_text(p), p.desc.g,
             p.desc.g_exp);
    send_packet_4096(p, settings_word(n == 1, n == 2, 2, 127, 2), 2);
    apb_check(REG_DESC_G, 32'h0007_FFFF, "g_max: DESC_G");
    vectors += p.n_sc * p.n_sym;
    drain();
    require(sb.ready_of(p.id()) == p.n_sc * p.n_sym, $sformatf(
            "g_max: packet %0d not all ready", p.id()));
  end
  expect_no_not_ready("g_max");
  layout_finish("g_max", vectors);
endtask

// Codes 6 and 7 on every present stream are refused, code 5 is taken, and
// an invalid push into a full queue raises both events
task automatic test_desc_codes();
  bb_packet p;
  bb_packet group[$];
  bb_desc_t bad;
  bit accepted;
  int unsigned invalid;
  longint t;
  int k;
  invalid = 0;
  p       = new_packet(4, 1, 4, '{5, 5, 5, 5});
  for (int unsigned n_s = 1; n_s <= BB_STREAMS; n_s++)
    for (int j = 0; j < int'(n_s); j++)
      for (int code = 6; code <= 7; code++) begin
        bad           = p.desc;
        bad.n_streams = n_s[2:0];
        bad.mods[j]   = code[BB_MOD_W-1:0];
        push_desc(bad, accepted);
        invalid++;
        require(!accepted, $sformatf("desc_codes: the model took code %0d on stream %0d of %0d",
                                     code, j, n_s));
        apb_check(REG_LAST_EVENT, {16'h0, bad.pkt_id, 8'(BB_EV_DESC_INVALID)}, $sformatf(
                  "desc_codes: LAST_EVENT after code %0d on stream %0d of %0d", code, j, n_s));
      end
  apb_check(REG_QUEUE_STATUS, 32'd0, "desc_codes: QUEUE_STATUS after the refused pushes");
  expect_count(BB_EV_DESC_INVALID, invalid);

  // a full queue of 4096-QAM packets, then code 7
  for (int n = 0; n < int'(CFG.desc_depth); n++) begin
    group.push_back(new_packet(4, 1, n % BB_STREAMS + 1, '{5, 5, 5, 5}));
    push_packet(group[n]);
  end
  apb_check(REG_QUEUE_STATUS, CFG.desc_depth, "desc_codes: QUEUE_STATUS with a full queue");
  bad         = group[0].desc;
  bad.mods[0] = 3'd7;
  push_desc(bad, accepted);
  invalid++;
  require(!accepted, "desc_codes: the model took code 7 into a full queue");
  expect_count(BB_EV_DESC_INVALID, invalid);
  expect_count(BB_EV_QUEUE_OVERFLOW, 1);

  // the queued packets run
  foreach (group[n]) begin
    k = chan_tlast_cycles.size();
    queue_chan(group[n], chan_pace());
    wait_chan_last(k, t);
    queue_symbols(group[n], 0, 1, line_pace(), qr_ready_cycle(group[n], t));
  end
  drain();
  foreach (group[n])
    require(sb.ready_of(group[n].id()) == group[n].n_sc, $sformatf(
            "desc_codes: queued packet %0d not all ready", group[n].id()));
  apb_check(REG_QUEUE_STATUS, 32'd0, "desc_codes: QUEUE_STATUS at the end");
  check_events(32'h300);
endtask

// full-scale channel and vectors at 4096-QAM, g at its largest mantissa
task automatic test_qam4096_saturation();
  bit top_exponent;
  corner_start("qam4096_saturation");
  top_exponent = 1'b0;
  foreach (corner_packets[n]) begin
    require(corner_packets[n].desc.g == 16'hFFFF, "qam4096_saturation: g below its maximum");
    if (corner_packets[n].desc.g_exp == 3'd7) top_exponent = 1'b1;
  end
  require(top_exponent, "qam4096_saturation: no packet at exponent 7");
  corner_run_all(chan_pace(), line_pace());
  corner_finish("qam4096_saturation");
  require(corner_saturated_ytil > 0 && corner_saturated_keys > 0,
          "qam4096_saturation: y~ was never clamped or no final key saturated");
endtask

// 4096-QAM vectors on the midpoints next to the outer points and at the
// centre, l2 and l-infinity
task automatic test_qam4096_ties();
  corner_start("qam4096_ties");
  corner_run_all(chan_pace(), line_pace());
  corner_finish("qam4096_ties");
  require(corner_outer_midpoints > 0 && corner_centres > 0,
          "qam4096_ties: no y~ on a midpoint next to an outer point or none at the centre");
  require(corner_ties[0] > 0 && corner_ties[1] > 0,
          "qam4096_ties: no exact LLR tie in one of the norms");
endtask
