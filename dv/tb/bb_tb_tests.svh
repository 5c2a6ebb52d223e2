// Butterbur-MIMO tests, included in the testbench module

function automatic int unsigned arg(input string name, input int unsigned fallback);
  int unsigned value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return fallback;
endfunction

function automatic logic [31:0] settings_word(input bit norm_linf, input bit extrinsic,
                                              input int unsigned shift, input int unsigned clip,
                                              input int unsigned scale);
  return {13'h0, 3'(scale), 1'b0, 7'(clip), 4'(shift), 2'b00, extrinsic, norm_linf};
endfunction

function automatic bb_pace line_pace();
  bb_pace pace;
  pace = new(8, 32, 0, 6);
  return pace;
endfunction

function automatic bb_pace chan_pace();
  bb_pace pace;
  pace = new(4, 16, 0, 4);
  return pace;
endfunction

function automatic bb_pace prior_pace();
  bb_pace pace;
  pace = new(1, 8, 0, 5);
  return pace;
endfunction

function automatic void random_mods(input int unsigned n_s, output int unsigned mods[BB_STREAMS]);
  for (int j = 0; j < BB_STREAMS; j++) mods[j] = (j < int'(n_s)) ? rng.below(MODULATIONS) : 0;
endfunction

function automatic int unsigned max_mod(input int unsigned mods[BB_STREAMS],
                                        input int unsigned n_s);
  int unsigned top;
  top = 0;
  for (int j = 0; j < int'(n_s); j++) if (mods[j] > top) top = mods[j];
  return top;
endfunction

task automatic require(input bit condition, input string what);
  if (!condition) fail(what);
endtask

// 1. one 4x2 QPSK packet
task automatic test_qpsk_4x2();
  bb_packet p;
  longint   start;
  bb_pace   rx;
  sink_ready_percent = arg("READY", 90);
  rx                 = new(8, 32, 4, 12);
  p                  = new_packet(arg("NSC", 64), arg("NSYM", 2), 2, '{0, 0, 0, 0}, 20.0);
  run_packet(p, chan_pace(), rx, start);
  drain();
  expect_no_not_ready("qpsk_4x2");
  require(sb.ready_of(p.id()) == p.n_sc * p.n_sym, "qpsk_4x2: not every vector came out");
endtask

// 2. channel of the second packet preprocessed while the first is detected
task automatic test_back_to_back();
  bb_packet first;
  bb_packet second;
  int unsigned mods[BB_STREAMS];
  int k;
  longint t1;
  longint t2;
  int unsigned n_sc;
  n_sc = arg("NSC", 48);
  random_mods(4, mods);
  first  = new_packet(n_sc, 2, 2, '{0, 0, 0, 0});
  second = new_packet(n_sc, 2, 4, mods);
  $display("second packet modulations %0d %0d %0d %0d", mods[0], mods[1], mods[2], mods[3]);
  push_packet(first);
  push_packet(second);
  k = chan_tlast_cycles.size();
  queue_chan(first, chan_pace());
  wait_chan_last(k, t1);
  queue_symbols(first, 0, first.n_sym, line_pace(), qr_ready_cycle(first, t1));
  queue_chan(second, chan_pace());
  u_chan_src.pending[0].at_cycle = qr_ready_cycle(first, t1);
  wait_chan_last(k + 1, t2);
  queue_symbols(second, 0, second.n_sym, line_pace(), qr_ready_cycle(second, t2));
  drain();
  $display("channel of packet %0d ended at %0d, data of packet %0d started at %0d", second.id(),
           t2, first.id(), first_vector_cycle[0]);
  require(t2 > first_vector_cycle[0],
          "back_to_back: the second channel did not overlap the first data");
  expect_no_not_ready("back_to_back");
  require(sb.ready_of(second.id()) == n_sc * second.n_sym,
          "back_to_back: second packet incomplete");
endtask

// 3. one vector per clock over a long symbol, latency of each vector
task automatic test_full_rate_4096();
  bb_packet p;
  int unsigned mods[BB_STREAMS];
  longint start;
  int unsigned n_sc;
  n_sc = arg("NSC", 4096);
  random_mods(4, mods);
  p = new_packet(n_sc, 1, 4, mods);
  run_packet(p, full_rate(), full_rate(), start);
  drain();
  $display("latency over %0d vectors: min %0d max %0d", sb.data_out, sb.latency_min,
           sb.latency_max);
  require(rx_tlast_cycles.size() == 1 && rx_tlast_cycles[0] - first_vector_cycle[0] == n_sc - 1,
          "full_rate_4096: the data input did not take one vector per clock");
  require(sb.latency_min == sb.latency_max && sb.latency_max <= 160,
          "full_rate_4096: latency not constant or over 160 cycles");
  expect_no_not_ready("full_rate_4096");
endtask

// 4. data exactly 2 N + 200 cycles after the last channel beat
task automatic test_qr_time();
  int unsigned n_sc;
  int unsigned streams[2] = '{4, 1};
  n_sc = arg("NSC", 4096);
  foreach (streams[s]) begin
    bb_packet p;
    int k;
    int first_count;
    longint first_beat_cycle;
    longint last_beat;
    longint start;
    longint beats_before;
    p = new_packet(n_sc, 1, streams[s], '{0, 1, 2, 3});
    push_packet(p);
    k            = chan_tlast_cycles.size();
    beats_before = chan_beats;
    queue_chan(p, full_rate());
    do @(negedge clk); while (chan_beats == beats_before);
    first_beat_cycle = cyc;
    wait_chan_last(k, last_beat);
    start       = qr_ready_cycle(p, last_beat);
    first_count = first_vector_cycle.size();
    queue_symbols(p, 0, 1, full_rate(), start);
    drain();
    $display("4x%0d, %0d subcarriers: channel took %0d cycles for %0d beats, data at %0d (+%0d)",
             streams[s], n_sc, last_beat - first_beat_cycle + 1, n_sc * streams[s],
             first_vector_cycle[first_count], first_vector_cycle[first_count] - last_beat);
    require(first_vector_cycle[first_count] == start, $sformatf(
            "qr_time: first vector accepted at %0d, not %0d", first_vector_cycle[first_count], start
            ));
    require(sb.not_ready_of(p.id()) == 0 && sb.ready_of(p.id()) == n_sc, $sformatf(
            "qr_time 4x%0d: %0d not ready, %0d ready of %0d",
            streams[s],
            sb.not_ready_of(
                p.id()
            ),
            sb.ready_of(
                p.id()
            ),
            n_sc
            ));
    // The QR takes one beat every second cycle after the first two, and the
    // two-entry input slice lets the port run two beats further ahead.
    if (streams[s] == 1)
      require(last_beat - first_beat_cycle + 1 >= 2 * n_sc - 4,
              "qr_time: 4x1 channel taken faster than one beat every second cycle");
  end
endtask

// 5. reset in mid-packet with the sources running, then the framing example
task automatic test_reset_mid_packet();
  bb_packet a;
  bb_packet b;
  bb_packet p5;
  bb_packet p6;
  bb_packet p7;
  longint start;
  longint t;
  int k;
  bb_pace slow;
  int unsigned n_sc;
  n_sc = arg("NSC", (CFG.subcarriers < 32) ? CFG.subcarriers : 32);

  // reset while packet a's data runs
  a = new_packet(n_sc, 4, 2, '{1, 0, 0, 0});
  b = new_packet(n_sc, 2, 2, '{0, 1, 0, 0});
  run_packet(a, chan_pace(), full_rate(), start);
  wait_until_cycle(start + n_sc + n_sc / 2);
  do_reset(3);

  // first cycle after reset: a register access and a channel start beat
  k = chan_tlast_cycles.size();
  queue_chan(b, full_rate());
  do @(negedge clk); while (next_cycle != 0);
  push_packet(b);
  apb_check(REG_SETTINGS, SETTINGS_RESET, "SETTINGS after reset");
  apb_check(REG_QUEUE_STATUS, 32'd1, "QUEUE_STATUS after one push");
  wait_chan_last(k, t);
  queue_symbols(b, 0, b.n_sym, full_rate(), qr_ready_cycle(b, t));
  drain();
  require(sb.ready_of(b.id()) == n_sc * b.n_sym && sb.not_ready_of(b.id()) == 0,
          "reset_mid_packet: the packet after reset is not complete and ready");

  // framing example: reset under data 5 and channel 6
  next_id = 5;
  p5      = new_packet(n_sc, 3, 2, '{0, 0, 0, 0});
  p6      = new_packet(n_sc, 2, 2, '{1, 1, 0, 0});
  p7      = new_packet(n_sc, 2, 2, '{0, 1, 0, 0});
  slow    = new(1, 2, 1, 3);
  push_packet(p5);
  push_packet(p6);
  k = chan_tlast_cycles.size();
  queue_chan(p5, chan_pace());
  wait_chan_last(k, t);
  start = qr_ready_cycle(p5, t);
  queue_symbols(p5, 0, p5.n_sym, slow, start);
  queue_chan(p6, slow);
  u_chan_src.pending[0].at_cycle = start + 20;
  wait_until_cycle(start + 70);
  require(u_rx_src.accepted > 0 && u_chan_src.pending.size() > 0,
          "reset_mid_packet: data 5 and channel 6 not under way at the reset");

  // The rest of channel 6 is dropped up to its TLAST, and then channel 7
  // ends with the next one. We count from before the reset because with few
  // subcarriers that rest is taken while the descriptors are pushed.
  k = chan_tlast_cycles.size();
  do_reset(2);
  push_packet(p6);
  push_packet(p7);
  queue_chan(p7, chan_pace());
  queue_symbols(p6, 0, p6.n_sym, line_pace());
  wait_chan_last(k + 1, t);
  queue_symbols(p7, 0, p7.n_sym, line_pace(), qr_ready_cycle(p7, t));
  drain();
  $display("framing example: data 6 not ready %0d of %0d, data 7 ready %0d of %0d",
           sb.not_ready_of(6), n_sc * p6.n_sym, sb.ready_of(7), n_sc * p7.n_sym);
  require(sb.not_ready_of(6) == n_sc * p6.n_sym, "framing example: data 6 not all not ready");
  require(sb.ready_of(7) == n_sc * p7.n_sym, "framing example: data 7 not all ready");
  expect_count(BB_EV_PACKET_SKIPPED, 1);
endtask

// 6. short run, meant for a random initial state
task automatic test_random_init();
  bb_packet p;
  longint   start;
  for (int n = 0; n < BB_EVENTS; n++) expect_count(n, 0);
  apb_check(REG_ID, ID_VALUE, "ID");
  apb_check(REG_SETTINGS, SETTINGS_RESET, "SETTINGS reset value");
  apb_check(REG_QUEUE_STATUS, 32'd0, "QUEUE_STATUS reset value");
  apb_check(REG_STATUS, 32'd0, "STATUS reset value");
  apb_check(REG_CTRL, 32'd1, "CTRL reset value");
  require(irq === 1'b0, "irq high after reset");
  for (int k = 0; k < 2; k++) begin
    p = new_packet(arg("NSC", 16), 2, 2, '{k, 0, 0, 0});
    run_packet(p, chan_pace(), line_pace(), start);
  end
  drain();
  expect_no_not_ready("random_init");
endtask

// 7. decoder stalls against the output buffer
task automatic test_stall_tolerance();
  bb_packet p;
  longint start;
  longint markers_before;
  longint delivered;
  int unsigned n_sc;
  int unsigned n_big;
  int unsigned stall[2] = '{64, 65};
  n_sc  = arg("NSC", 256);
  n_big = arg("NSC_BIG", 4096);

  foreach (stall[s]) begin
    markers_before = sb.markers;
    p = new_packet(n_sc, 1, 2, '{1, 1, 0, 0});
    run_packet(p, full_rate(), full_rate(), start);
    add_stall(start + LATENCY + 40, stall[s]);
    drain();
    delivered = sb.ready_of(p.id()) + sb.not_ready_of(p.id());
    $display("stall of %0d cycles: %0d markers, %0d of %0d vectors delivered", stall[s],
             sb.markers - markers_before, delivered, n_sc);
    if (stall[s] == 64)
      require(sb.markers == markers_before && delivered == n_sc,
              "stall_tolerance: a 64-cycle stall lost vectors");
    else
      require(
          sb.markers == markers_before + 1 && sb.marker_counts[$] == n_sc - delivered &&
              delivered < n_sc,
          "stall_tolerance: a 65-cycle stall did not give one marker");
  end

  // across several short symbols: 64 vectors fill the buffer during the
  // stall, and the drop span then covers the last four symbols of 16
  markers_before = sb.markers;
  p = new_packet(16, 8, 2, '{0, 0, 0, 0});
  run_packet(p, full_rate(), full_rate(), start);
  add_stall(start + LATENCY - 2, 200);
  drain();
  delivered = sb.ready_of(p.id()) + sb.not_ready_of(p.id());
  $display("stall over several symbols: %0d markers, %0d dropped, %0d delivered",
           sb.markers - markers_before, 128 - delivered, delivered);
  require(sb.markers > markers_before && delivered < 128 && delivered >= 64,
          "stall_tolerance: no marker for the stall over several symbols");

  // overrun in the middle of a long symbol
  markers_before = sb.markers;
  p = new_packet(n_big, 1, 1, '{0, 0, 0, 0});
  run_packet(p, full_rate(), full_rate(), start);
  add_stall(start + LATENCY + n_big / 2, 150);
  drain();
  delivered = sb.ready_of(p.id()) + sb.not_ready_of(p.id());
  $display("overrun in a %0d-subcarrier symbol: marker count %0d, %0d delivered", n_big,
           (sb.markers > markers_before) ? sb.marker_counts[$] : 0, delivered);
  require(sb.markers == markers_before + 1 && sb.marker_counts[$] == n_big - delivered,
          "stall_tolerance: mid-symbol overrun not one marker with the rest of the symbol");
  expect_count(BB_EV_OVERRUN, sb.dropped);
endtask

// 8. second pass with a-priori LLRs
task automatic test_apriori();
  bb_packet p;
  int k;
  longint t;
  int unsigned passes;
  int unsigned n_sc;
  n_sc   = arg("NSC", 32);
  passes = arg("NSYM", 2);

  for (int variant = 0; variant < 2; variant++) begin
    p = new_packet(n_sc, 2 * passes, 2, '{1, 0, 0, 0});
    if (variant == 1) write_settings(settings_word(0, 1, 2, 100, 1));
    push_packet(p);
    k = chan_tlast_cycles.size();
    queue_chan(p, chan_pace());
    wait_chan_last(k, t);
    queue_symbols(p, 0, passes, line_pace(), qr_ready_cycle(p, t));
    queue_symbols(p, passes, passes, line_pace(), -1, 1'b1, 0);
    for (int unsigned s = 0; s < passes; s++)
    queue_prior(p, passes + s, s, prior_pace(), (variant == 1 && s == 0) ? 5 : -1,
                (variant == 1 && s == 0) ? 10 : -1);
    drain();
  end
  $display("a-priori used %0d, a-priori error %0d, prior beats taken %0d", sb.apriori_used_out,
           sb.apriori_err_out, prior_beats);
  require(sb.apriori_used_out == 2 * n_sc * passes - 1 && sb.apriori_err_out == 1,
          "apriori: flags do not show one missing beat in two passes");
  require(prior_beats == 2 * n_sc * passes, "apriori: not every a-priori beat was taken");
  expect_count(BB_EV_APRIORI_ERROR, 2);
  expect_no_not_ready("apriori");
endtask

// 9. error outcomes, counters, STATUS and irq
task automatic test_errors();
  bb_packet p;
  bb_packet normal[2];
  bb_packet group[5];
  bb_desc_t bad;
  bit accepted;
  longint start;
  longint t;
  longint t0;
  int k;
  logic [31:0] value;
  logic err;
  int unsigned invalid;
  longint c;
  longint offset;
  bb_packet early;
  bb_packet late;
  bb_beat early_beats[$];
  bb_beat late_beats[$];
  cover_declare_channel();

  // registers
  apb_check(REG_ID, ID_VALUE, "ID");
  apb_check(REG_SETTINGS, SETTINGS_RESET, "SETTINGS reset value");
  apb_check(REG_CTRL, 32'd1, "CTRL reset value");
  apb_access(1'b0, 12'h0FC, 32'h0, value, err);
  require(err === 1'b1 && value === 32'h0, "unmapped read: no PSLVERR or nonzero data");
  apb_access(1'b1, 12'h024, 32'hFFFF_FFFF, value, err);
  require(err === 1'b1, "unmapped write: no PSLVERR");
  apb_check(REG_PRIOR_WAIT, PRIOR_WAIT_RESET, "PRIOR_WAIT reset value");
  apb_access(1'b1, REG_ID, 32'h0, value, err);
  require(err === 1'b0, "write to ID gave PSLVERR");
  apb_check(REG_ID, ID_VALUE, "ID after a write");

  // invalid descriptors
  p       = new_packet(16, 1, 2, '{0, 0, 0, 0});
  invalid = 0;
  for (int v = 0; v < 6; v++) begin
    bad = p.desc;
    case (v)
      0: bad.n_sc = 0;
      1: bad.n_sc = 13'd4097;
      2: bad.n_sym = 0;
      3: bad.n_streams = 0;
      4: bad.n_streams = 3'd5;
      default: bad.mods[1] = 3'd6;
    endcase
    push_desc(bad, accepted);
    invalid++;
    require(!accepted, $sformatf("model took invalid descriptor %0d", v));
  end
  apb_check(REG_QUEUE_STATUS, 32'd0, "QUEUE_STATUS after invalid pushes");

  // index error: four vectors beyond N_sc
  p = new_packet(20, 2, 2, '{0, 0, 0, 0});
  push_packet(p);
  k = chan_tlast_cycles.size();
  queue_chan(p, chan_pace());
  wait_chan_last(k, t);
  queue_symbols(p, 0, 1, line_pace(), qr_ready_cycle(p, t), 1'b0, -1, 24);
  queue_symbols(p, 1, 1, line_pace());

  // early channel TLAST inside subcarrier 10
  early = new_packet(16, 1, 2, '{1, 0, 0, 0});
  push_packet(early);
  k = chan_tlast_cycles.size();
  early.chan_beats(early_beats, rng, chan_pace(), 2 * 10);
  foreach (early_beats[n]) u_chan_src.push(early_beats[n]);
  wait_chan_last(k, t);
  queue_symbols(early, 0, 1, line_pace(), qr_ready_cycle(early, t));

  // late channel TLAST
  late = new_packet(16, 1, 2, '{0, 1, 0, 0});
  push_packet(late);
  k = chan_tlast_cycles.size();
  late.chan_beats(late_beats, rng, chan_pace(), -1, 5);
  foreach (late_beats[n]) u_chan_src.push(late_beats[n]);
  wait_chan_last(k, t);
  queue_symbols(late, 0, 1, line_pace(), qr_ready_cycle(late, t));
  drain();
  require(sb.index_err_out == 4, $sformatf("%0d index errors, expected 4", sb.index_err_out));
  require(sb.not_ready_out == 6, $sformatf(
          "%0d not ready after an early TLAST, expected 6", sb.not_ready_out));

  // deadline miss: data before channel
  p               = new_packet(16, 1, 2, '{0, 0, 0, 0});
  p.desc.deadline = 64'(cyc + 100);
  push_packet(p);
  queue_symbols(p, 0, 1, line_pace());
  drain();
  require(sb.not_ready_of(p.id()) == 16, "deadline packet: data not all not ready");
  k  = chan_tlast_cycles.size();
  t0 = cyc;
  queue_chan(p, chan_pace());
  wait_chan_last(k, t);
  $display("dropped channel of %0d beats took %0d cycles", 2 * 16, t - t0);
  require(t - t0 < 2 * 2 * 16 + 100, "the dropped channel was not taken at rate");
  foreach (normal[n]) begin
    normal[n] = new_packet(16, 2, 2, '{n, 1, 0, 0});
    run_packet(normal[n], chan_pace(), line_pace(), start);
  end
  drain();
  foreach (normal[n])
    require(sb.ready_of(normal[n].id()) == 32, "packets after the deadline miss not all ready");

  // queue overflow, then the channel and data sides skip three descriptors
  apb_check(REG_QUEUE_STATUS, 32'd0, "QUEUE_STATUS before the overflow");
  foreach (group[n]) begin
    group[n] = new_packet(8, 1, 1, '{0, 0, 0, 0});
    push_desc(group[n].desc, accepted);
    require(accepted == (n < 4), $sformatf("model verdict %0d on push %0d of 5", accepted, n));
  end
  apb_check(REG_QUEUE_STATUS, 32'd4, "QUEUE_STATUS with a full queue");
  k = chan_tlast_cycles.size();
  queue_chan(group[3], chan_pace());
  wait_chan_last(k, t);
  queue_symbols(group[3], 0, 1, line_pace(), qr_ready_cycle(group[3], t));
  drain();
  require(sb.ready_of(group[3].id()) == 8, "packet after the skips not ready");
  apb_check(REG_QUEUE_STATUS, 32'd0, "QUEUE_STATUS after the skips");

  // counts we know without the model
  expect_count(BB_EV_INDEX_ERROR, 4);
  expect_count(BB_EV_CHANNEL_LENGTH, 2);
  cover_channel_length(early.desc, early_beats);
  cover_channel_length(late.desc, late_beats);
  expect_count(BB_EV_DESC_INVALID, invalid);
  expect_count(BB_EV_QUEUE_OVERFLOW, 1);
  expect_count(BB_EV_CHANNEL_DROP, 1);
  expect_count(BB_EV_DEADLINE_MISS, 1);
  expect_count(BB_EV_PACKET_SKIPPED, 6);
  expect_count(BB_EV_NOT_READY, sb.not_ready_out);
  expect_count(BB_EV_OVERRUN, 0);
  check_events(32'h577);

  // irq, W1C and counter clear
  apb_write(REG_IRQ_ENABLE, 32'h7FF);
  wait_cycles(2);
  require(irq === 1'b1, "irq low with events pending and enabled");
  apb_write(REG_STATUS, 32'h7FF);
  wait_cycles(2);
  require(irq === 1'b0, "irq high after STATUS was cleared");
  apb_check(REG_STATUS, 32'h0, "STATUS after W1C");
  apb_write(REG_CTRL, 32'h3);
  apb_check(REG_CTRL, 32'h1, "CTRL after a counter clear");
  for (int n = 0; n < BB_EVENTS; n++) expect_count(n, 0);
  check_events(32'h577);

  // time base read, then a load; a read returns the setup cycle's value
  apb_read(REG_TIME_LO, value);
  require(longint'(value) == apb_setup_cycle, $sformatf(
          "TIME_LO %0d, read with its setup in cycle %0d", value, apb_setup_cycle));
  apb_check(REG_TIME_HI, 32'h0, "TIME_HI");
  apb_write(REG_TIME_LOAD_LO, 32'h8000_0000);
  apb_write(REG_TIME_LOAD_HI, 32'h0000_0001);
  apb_write(REG_TIME_CMD, 32'h1);
  // the access cycle follows the setup, the load shows in the cycle after it
  c = apb_setup_cycle + 2;
  apb_read(REG_TIME_LO, value);
  offset = apb_setup_cycle - c;
  require(longint'(value) - 64'h8000_0000 == offset, $sformatf(
          "TIME_LO after a load %h, setup %0d cycles after the load", value, offset));
  apb_check(REG_TIME_HI, 32'h1, "TIME_HI after a load");

  // TIME_HI keeps bits 63:32 of the TIME_LO read's setup cycle, here the
  // last one before the carry into bit 32
  apb_write(REG_TIME_LOAD_LO, 32'hFFFF_FFFF - 32'(offset));
  apb_write(REG_TIME_LOAD_HI, 32'h0);
  apb_write(REG_TIME_CMD, 32'h1);
  c = apb_setup_cycle + 2;
  apb_read(REG_TIME_LO, value);
  require(apb_setup_cycle - c == offset && value == 32'hFFFF_FFFF, $sformatf(
          "TIME_LO %h before the carry, setup %0d cycles after the load", value,
          apb_setup_cycle - c));
  apb_check(REG_TIME_HI, 32'h0, "TIME_HI captured in the setup cycle before the carry");
endtask

// 10. every stream count, modulation, norm and LLR mode
task automatic test_all_modulations();
  int unsigned n_sc;
  int unsigned count;
  int unsigned symbols_done[$];
  bb_packet sent[$];
  n_sc  = arg("NSC", 8);
  count = 0;
  cover_declare_shapes();
  for (int unsigned n_s = 1; n_s <= 4; n_s++) begin
    int unsigned cases;
    cases = (n_s == 1) ? MODULATIONS : 4;
    for (int unsigned c = 0; c < cases; c++) begin
      bb_packet p;
      int unsigned mods[BB_STREAMS];
      bit norm_linf;
      bit extrinsic;
      logic [31:0] settings;
      int k;
      longint t;
      norm_linf = c[0];
      extrinsic = c[1];
      for (int j = 0; j < BB_STREAMS; j++)
      mods[j] = (j < int'(n_s)) ? ((n_s * (c + 1) + unsigned'(j)) % MODULATIONS) : 0;
      if (n_s == 1) begin
        norm_linf = (rng.below(2) != 0);
        extrinsic = (rng.below(2) != 0);
      end
      settings = (count == 0) ? settings_word(norm_linf, extrinsic, 2, 127, 2) :
          settings_word(norm_linf, extrinsic, rng.below(5), rng.range(1, 127), rng.below(4));
      // at most three descriptors queued
      if (count >= 2) do @(negedge clk); while (rx_tlast_cycles.size() < symbols_done[count-2]);
      p = new_packet(n_sc, 2, n_s, mods,
                     6.0 + 5.0 * real'(max_mod(mods, n_s)) + real'(rng.range(-3, 3)));
      $display("packet %0d: %0d streams, modulations %0d %0d %0d %0d, settings %h", p.id(), n_s,
               mods[0], mods[1], mods[2], mods[3], settings);
      write_settings(settings);
      push_packet(p);
      k = chan_tlast_cycles.size();
      queue_chan(p, chan_pace());
      wait_chan_last(k, t);
      queue_symbols(p, 0, 1, line_pace(), qr_ready_cycle(p, t));
      queue_symbols(p, 1, 1, line_pace(), -1, 1'b1, 0);
      queue_prior(p, 1, 0, prior_pace());
      symbols_done.push_back(2 * (count + 1));
      sent.push_back(p);
      count++;
    end
  end
  drain();
  $display("%0d packets", count);
  foreach (sent[n])
    if (sb.ready_of(sent[n].id()) == 2 * n_sc) begin
      for (int j = 0; j < int'(sent[n].n_s); j++)
        cover_shape(sent[n].n_s, sent[n].mods[j], sent[n].n_rx);
      cover_qr_mode(sent[n].n_s, sent[n].n_rx, sent[n].desc.qr_mmse);
    end
  expect_no_not_ready("all_modulations");
  require(sb.apriori_used_out == count * n_sc, "all_modulations: a-priori beats not all joined");
endtask

// 11. vectors from +STIM at full rate, LLR beats to +HARD for the bit error rate
function automatic bit stim_line(input int fd, output string line);
  while ($fgets(line, fd) > 0) if (line.len() > 1 && line[0] != "#") return 1'b1;
  return 1'b0;
endfunction

task automatic test_accuracy();
  string stim_path;
  string hard_path;
  string line;
  int stim;
  int hard;
  bit writing;
  bit accepted;
  longint written;
  longint expected;
  int unsigned packet_sc[$];
  int count;
  int n_sc;
  int n_s;
  int g;
  int g_exp;
  int n_rx;
  int qr_mode;
  int groups;
  int mods[BB_STREAMS];
  logic [BB_ANTENNAS*$bits(bb_cplx_t)-1:0] word;

  // files
  if (!$value$plusargs("STIM=%s", stim_path) || !$value$plusargs("HARD=%s", hard_path)) begin
    fail("accuracy: +STIM and +HARD are required");
    return;
  end
  stim = $fopen(stim_path, "r");
  hard = $fopen(hard_path, "w");
  if (stim == 0 || hard == 0) begin
    fail($sformatf("accuracy: cannot open %s or %s", stim_path, hard_path));
    return;
  end
  $fdisplay(hard, "# generated by the accuracy test of dv/tb from %s", stim_path);
  $fdisplay(hard, "# subcarrier, TUSER bits 36:32, TDATA");

  // LLR writer
  writing = 1'b1;
  written = 0;
  fork
    while (writing) begin
      @(negedge clk);
      if (!in_reset && llr_tvalid && llr_tready && !llr_tuser[32]) begin
        $fdisplay(hard, "%0d %h %h", llr_tuser[11:0], llr_tuser[36:32], llr_tdata);
        written++;
      end
    end
  join_none

  // packets: channel of the next one while this one is detected
  expected = 0;
  forever begin
    bb_desc_t d;
    bb_beat rx[$];
    longint t;
    int k;
    if (!stim_line(stim, line)) break;
    g_exp   = 0;
    n_rx    = 4;
    qr_mode = 0;
    count = $sscanf(line, "packet %d %d %d %d %d %d %d %d %d %d", n_sc, n_s, mods[0], mods[1],
                    mods[2], mods[3], g, g_exp, n_rx, qr_mode);
    groups = n_rx / BB_BEAT_ENTRIES;
    if (count < 7 || (n_rx != 4 && n_rx != 8) || (qr_mode != 0 && qr_mode != 1)) begin
      fail($sformatf("accuracy: bad packet line '%s'", line));
      break;
    end
    d           = '0;
    d.pkt_id    = next_id[BB_PKT_W-1:0];
    d.n_sc      = n_sc[BB_NSC_W-1:0];
    d.n_sym     = 1;
    d.n_streams = n_s[2:0];
    d.n_rx      = BB_NRX_W'(n_rx);
    d.qr_mmse   = qr_mode[0];
    for (int j = 0; j < BB_STREAMS; j++) d.mods[j] = mods[j][BB_MOD_W-1:0];
    d.g        = g[BB_G_W-1:0];
    d.g_exp    = g_exp[BB_G_EXP_W-1:0];
    d.deadline = '1;
    next_id    = (next_id + 1) % 256;
    push_desc(d, accepted);
    require(accepted, $sformatf("accuracy: model refused packet %0d", d.pkt_id));

    for (int n = 0; n < n_sc * (n_s * groups + 1); n++) begin
      bb_beat b;
      if (!stim_line(stim, line) || $sscanf(line, "%h", word) != 1) begin
        fail($sformatf("accuracy: %s ends inside packet %0d", stim_path, d.pkt_id));
        break;
      end
      b      = new;
      b.data = BB_LLR_BITS'(word);
      b.gap  = 0;
      // channel beats first, groups of a column in a row, then the vectors
      if (n < n_sc * n_s * groups) begin
        bb_chan_user_t u;
        u.group      = (groups > 1) && (n % 2 == 1);
        u.pkt_id     = d.pkt_id;
        u.column     = 2'((n / groups) % n_s);
        u.subcarrier = BB_SC_W'(n / (groups * n_s));
        b.user       = 33'(u);
        b.last       = (n == n_sc * n_s * groups - 1);
        u_chan_src.push(b);
      end else begin
        bb_rx_user_t u;
        u.apriori    = 1'b0;
        u.pkt_id     = d.pkt_id;
        u.symbol     = '0;
        u.subcarrier = BB_SC_W'(n - n_sc * n_s * groups);
        b.user       = 33'(u);
        b.last       = (n == n_sc * (n_s * groups + 1) - 1);
        rx.push_back(b);
      end
    end
    if (errors != 0) break;

    k = chan_tlast_cycles.size();
    wait_chan_last(k, t);
    rx[0].at_cycle = t + 2 * n_sc + 200;
    foreach (rx[n]) u_rx_src.push(rx[n]);
    packet_sc.push_back(n_sc);
    expected += n_sc;
  end
  $fclose(stim);

  drain();
  writing = 1'b0;
  wait_cycles(2);
  $fclose(hard);

  // every vector out, one per clock in and no stall
  $display("accuracy: %0d packets, %0d of %0d vectors written to %s", packet_sc.size(), written,
           expected, hard_path);
  require(expected > 0 && written == expected, "accuracy: not every vector was written");
  require(sb.markers == 0, "accuracy: overrun markers at full rate with no stall");
  require(rx_tlast_cycles.size() == packet_sc.size(), "accuracy: symbol count differs");
  foreach (packet_sc[p])
    require(
        p < rx_tlast_cycles.size() &&
              rx_tlast_cycles[p] - first_vector_cycle[p] == packet_sc[p] - 1,
        $sformatf("accuracy: packet %0d did not take one vector per clock", p));
  expect_no_not_ready("accuracy");
endtask

// 12. bounded a-priori wait
task automatic send_vector(input bb_packet p, input int unsigned sym, input int unsigned sc,
                           input bit flag, input bit last, input longint at_cycle = -1);
  bb_beat b;
  b          = p.vector_beat(sym, sym, sc, flag, last);
  b.at_cycle = at_cycle;
  u_rx_src.push(b);
endtask

task automatic send_prior(input bb_packet p, input int unsigned sym, input int unsigned sc,
                          input longint at_cycle = -1);
  bb_beat b;
  b          = p.prior_beat(rng, sym, sym, sc);
  b.at_cycle = at_cycle;
  u_prior_src.push(b);
endtask

// both sources done and the data slice empty, so the next vector meets a free join
task automatic join_quiet();
  do @(negedge clk); while (!u_rx_src.idle() || !u_prior_src.idle() || bb_model_held(1) != 0);
endtask

// what a vector must show at the output: stamp -1 means its own port transfer
typedef struct {
  int unsigned sym;
  int unsigned sc;
  longint      stamp;
  bit          used;
  bit          error;
} prior_case_t;

prior_case_t prior_cases[$];

function automatic void expect_vector(input int unsigned sym, input int unsigned sc,
                                      input longint stamp, input bit used, input bit error);
  prior_cases.push_back('{sym, sc, stamp, used, error});
endfunction

task automatic test_prior_wait();
  bb_packet p;
  longint t;
  longint w;
  longint last_beat;
  longint first;
  int k;
  int unsigned limit;
  int unsigned prior_errors;
  bb_seen_t seen;
  limit        = arg("WAIT", 20);
  prior_errors = 0;

  p            = new_packet(16, 6, 2, '{1, 0, 0, 0});
  push_packet(p);
  apb_check(REG_PRIOR_WAIT, PRIOR_WAIT_RESET, "PRIOR_WAIT reset value");
  apb_write(REG_PRIOR_WAIT, limit);
  k = chan_tlast_cycles.size();
  queue_chan(p, chan_pace());
  wait_chan_last(k, last_beat);

  // vectors without the flag never wait, a beat held at the join or not
  send_prior(p, 1, 0);
  k = rx_tlast_cycles.size();
  queue_symbols(p, 0, 1, full_rate(), qr_ready_cycle(p, last_beat));
  for (int unsigned sc = 0; sc < 16; sc++) expect_vector(0, sc, -1, 1'b0, 1'b0);
  join_quiet();
  require(rx_tlast_cycles[k] - first_vector_cycle[k] == 15,
          "prior_wait: unflagged symbol not taken one vector per clock");

  // symbol 1: beat held, one cycle before the limit, at it, one after
  send_vector(p, 1, 0, 1'b1, 1'b0, cyc + 4);
  expect_vector(1, 0, -1, 1'b1, 1'b0);
  join_quiet();
  t = cyc + 4;
  send_vector(p, 1, 1, 1'b1, 1'b0, t);
  send_prior(p, 1, 1, t + limit - 1);
  expect_vector(1, 1, t + limit - 1, 1'b1, 1'b0);
  join_quiet();
  t = cyc + 4;
  send_vector(p, 1, 2, 1'b1, 1'b0, t);
  send_prior(p, 1, 2, t + limit);
  expect_vector(1, 2, t + limit, 1'b1, 1'b0);
  join_quiet();
  t = cyc + 4;
  send_vector(p, 1, 3, 1'b1, 1'b0, t);
  send_prior(p, 1, 3, t + limit + 1);
  expect_vector(1, 3, t + limit, 1'b0, 1'b1);
  prior_errors++;
  join_quiet();

  // the late beat is dropped as older, at an edge that is not counted
  t = cyc + 4;
  send_vector(p, 1, 4, 1'b1, 1'b0, t);
  send_prior(p, 1, 4, t);
  expect_vector(1, 4, t + 1, 1'b1, 1'b0);
  prior_errors++;
  join_quiet();
  for (int unsigned sc = 5; sc < 16; sc++) begin
    send_vector(p, 1, sc, 1'b1, sc == 15);
    send_prior(p, 1, sc);
    expect_vector(1, sc, -1, 1'b1, 1'b0);
  end
  join_quiet();

  // symbol 2: the decoder never sends the beat of the last vector
  for (int unsigned sc = 0; sc < 15; sc++) begin
    send_vector(p, 2, sc, 1'b1, 1'b0);
    send_prior(p, 2, sc);
    expect_vector(2, sc, -1, 1'b1, 1'b0);
  end
  join_quiet();
  t = cyc + 4;
  send_vector(p, 2, 15, 1'b1, 1'b1, t);
  expect_vector(2, 15, t + limit, 1'b0, 1'b1);
  prior_errors++;
  join_quiet();

  // symbol 3: a lower limit written during a wait applies from the next edge
  apb_write(REG_PRIOR_WAIT, 1000);
  t = cyc + 4;
  send_vector(p, 3, 0, 1'b1, 1'b0, t);
  wait_until_cycle(t + 40);
  apb_write(REG_PRIOR_WAIT, 10);
  w = apb_setup_cycle + 1;
  expect_vector(3, 0, w, 1'b0, 1'b1);
  prior_errors++;
  join_quiet();
  first = cyc + 4;
  for (int unsigned sc = 1; sc < 16; sc++) begin
    send_vector(p, 3, sc, 1'b1, sc == 15, first);
    send_prior(p, 3, sc, first);
    expect_vector(3, sc, -1, 1'b1, 1'b0);
  end
  join_quiet();

  // symbol 4: W = 65535, reserved bits read zero
  apb_write(REG_PRIOR_WAIT, 32'h0001_FFFF);
  apb_check(REG_PRIOR_WAIT, 32'h0000_FFFF, "PRIOR_WAIT after writing 0x1FFFF");
  watchdog_cycles = 3 * 65536;
  t = cyc + 4;
  send_vector(p, 4, 0, 1'b1, 1'b0, t);
  send_prior(p, 4, 0, t + 65535);
  expect_vector(4, 0, t + 65535, 1'b1, 1'b0);
  join_quiet();
  t = cyc + 4;
  send_vector(p, 4, 1, 1'b1, 1'b0, t);
  expect_vector(4, 1, t + 65535, 1'b0, 1'b1);
  prior_errors++;
  join_quiet();
  for (int unsigned sc = 2; sc < 16; sc++) begin
    send_vector(p, 4, sc, 1'b1, sc == 15);
    send_prior(p, 4, sc);
    expect_vector(4, sc, -1, 1'b1, 1'b0);
  end
  join_quiet();

  // symbol 5: W = 0, last because a fault here upsets the rest
  apb_write(REG_PRIOR_WAIT, 0);
  apb_check(REG_PRIOR_WAIT, 0, "PRIOR_WAIT after writing 0");
  t = cyc + 4;
  send_vector(p, 5, 0, 1'b1, 1'b0, t);
  send_prior(p, 5, 0, t);
  expect_vector(5, 0, t, 1'b1, 1'b0);
  join_quiet();
  t = cyc + 4;
  send_vector(p, 5, 1, 1'b1, 1'b0, t);
  send_prior(p, 5, 1, t + 1);
  expect_vector(5, 1, t, 1'b0, 1'b1);
  prior_errors++;
  join_quiet();
  t = cyc + 4;
  send_vector(p, 5, 2, 1'b1, 1'b0, t);
  send_prior(p, 5, 2, t);
  expect_vector(5, 2, t + 1, 1'b1, 1'b0);
  prior_errors++;
  join_quiet();
  first = cyc + 4;
  for (int unsigned sc = 3; sc < 16; sc++) begin
    send_vector(p, 5, sc, 1'b1, sc == 15, first);
    send_prior(p, 5, sc, first);
    expect_vector(5, sc, -1, 1'b1, 1'b0);
  end
  join_quiet();
  drain();

  // every vector against its case
  foreach (prior_cases[n]) begin
    prior_case_t c;
    longint stamp;
    c     = prior_cases[n];
    seen  = sb.seen_of(p.id(), c.sym, c.sc);
    stamp = (c.stamp < 0) ? seen.transfer : c.stamp;
    if (seen.stamp < 0) begin
      $display("prior_wait: sym %0d sc %0d never came out", c.sym, c.sc);
      fail("prior_wait: a vector never came out");
    end else if (seen.stamp != stamp || seen.flags.apriori_used != c.used ||
                 seen.flags.apriori_err != c.error) begin
      $display(
           "prior_wait: sym %0d sc %0d stamp %0d used %0b error %0b, expected %0d %0b %0b",
           c.sym,
           c.sc,
           seen.stamp,
           seen.flags.apriori_used,
           seen.flags.apriori_err,
           stamp,
           c.used,
           c.error
      );
      fail("prior_wait: a vector differs from its case");
    end
  end
  require(prior_cases.size() == 96, "prior_wait: not every vector has a case");
  $display("prior_wait: %0d vectors checked, limit %0d", prior_cases.size(), limit);
  expect_count(BB_EV_APRIORI_ERROR, prior_errors);
  expect_no_not_ready("prior_wait");
endtask

// 13. the reduced build: two shapes, the queue and N_sc limits, an overrun
task automatic test_reduced();
  bb_packet first;
  bb_packet second;
  bb_packet third;
  bb_desc_t bad;
  bit accepted;
  longint t;
  longint start;
  int k;
  int unsigned n_sc;
  int unsigned overflows;
  int unsigned invalid;
  longint markers_before;
  longint delivered;
  n_sc      = CFG.subcarriers;
  overflows = 0;
  invalid   = 0;
  $display("build: K %0d, window %0d, %0d levels, %0d subcarriers, queue %0d, buffer %0d",
           CFG.k, CFG.window, CFG.levels, CFG.subcarriers, CFG.desc_depth, CFG.skid_depth);

  // N_sc above the build's limit, then a full queue
  first = new_packet(n_sc, 2, 2, '{1, 0, 0, 0});
  bad   = first.desc;
  bad.n_sc = 13'(n_sc + 1);
  push_desc(bad, accepted);
  require(!accepted, "reduced: model took N_sc above the limit");
  invalid++;
  second = new_packet(n_sc - 4, 3, 4, '{0, 1, 2, 1});
  push_packet(first);
  push_packet(second);
  apb_check(REG_QUEUE_STATUS, CFG.desc_depth, "QUEUE_STATUS with a full queue");
  push_desc(first.desc, accepted);
  require(!accepted, "reduced: model took a push to a full queue");
  overflows++;

  // 4x2 16-QAM and QPSK, then 4x4 mixed with an a-priori pass
  k = chan_tlast_cycles.size();
  queue_chan(first, chan_pace());
  wait_chan_last(k, t);
  queue_symbols(first, 0, first.n_sym, line_pace(), qr_ready_cycle(first, t));
  queue_chan(second, chan_pace());
  wait_chan_last(k + 1, t);
  queue_symbols(second, 0, 2, line_pace(), qr_ready_cycle(second, t));
  queue_symbols(second, 2, 1, line_pace(), -1, 1'b1, 0);
  queue_prior(second, 2, 0, prior_pace());
  drain();
  require(sb.ready_of(first.id()) == first.n_sc * first.n_sym,
          "reduced: first packet not all ready");
  require(sb.ready_of(second.id()) == second.n_sc * second.n_sym,
          "reduced: second packet not all ready");
  require(sb.apriori_used_out == second.n_sc, "reduced: a-priori beats not all joined");

  // a stall longer than the buffer at full rate drops the rest of the symbol,
  // on 8x1 to have both antenna counts in this build
  markers_before = sb.markers;
  third = new_packet(n_sc, 2, 1, '{2, 0, 0, 0}, -1.0, 8);
  run_packet(third, full_rate(), full_rate(), start);
  add_stall(start + LATENCY + 3, CFG.skid_depth + 6);
  drain();
  delivered = sb.ready_of(third.id()) + sb.not_ready_of(third.id());
  $display("reduced: stall of %0d cycles, %0d markers, %0d of %0d vectors delivered",
           CFG.skid_depth + 6, sb.markers - markers_before, delivered, 2 * n_sc);
  require(sb.markers > markers_before && delivered < 2 * n_sc && delivered >= CFG.skid_depth,
          "reduced: no overrun marker for a stall past the buffer");
  expect_count(BB_EV_OVERRUN, sb.dropped);
  expect_count(BB_EV_DESC_INVALID, invalid);
  expect_count(BB_EV_QUEUE_OVERFLOW, overflows);
  expect_no_not_ready("reduced");
endtask

// 14. every input offered in the first cycle after reset
task automatic test_first_cycle();
  bb_packet p;
  bb_packet q;
  bb_beat beats[$];
  bb_seen_t seen;
  logic [31:0] value;
  longint start;
  longint push_edge;
  longint enable_edge;
  longint seen_vectors;
  longint t;
  int k;
  int unsigned n_sc;
  n_sc = arg("NSC", 16);

  // The flagged opening vector and the channel wait in their slices for the
  // descriptor, the a-priori beat waits for the vector.
  p = new_packet(n_sc, 2, 2, '{1, 1, 0, 0});
  do_reset(2);
  k = chan_tlast_cycles.size();
  p.chan_beats(beats, rng, full_rate());
  beats[0].at_cycle = 0;
  foreach (beats[n]) u_chan_src.push(beats[n]);
  send_vector(p, 0, 0, 1'b1, 1'b0, 0);
  send_prior(p, 0, 0, 0);

  // the read's setup phase is the last reset cycle, its access the first after
  apb_read(REG_ID, value);
  require(apb_setup_cycle == -1 && value == ID_VALUE, $sformatf(
          "first cycle: ID %h read with its setup in cycle %0d", value, apb_setup_cycle));
  require(first_cycle_seen == 4'b1111, $sformatf(
          "first cycle: transfers %b (APB access, a-priori, data, channel), expected all", first_cycle_seen));
  apb_read(REG_TIME_LO, value);
  require(value == apb_setup_cycle, $sformatf(
          "first cycle: TIME_LO %0d read with its setup in cycle %0d", value, apb_setup_cycle));
  apb_check(REG_SETTINGS, SETTINGS_RESET, "SETTINGS in the first cycles after reset");
  push_packet(p);
  push_edge = apb_setup_cycle + 1;
  wait_chan_last(k, t);
  start = qr_ready_cycle(p, t);
  for (int unsigned sc = 1; sc < n_sc; sc++)
    send_vector(p, 0, sc, 1'b0, sc == n_sc - 1, (sc == 1) ? start : -1);
  queue_symbols(p, 1, 1, line_pace());
  drain();
  seen = sb.seen_of(p.id(), 0, 0);
  require(seen.transfer == 0 && seen.stamp == push_edge && seen.flags.apriori_used &&
              seen.flags.not_ready, $sformatf(
          "first cycle: opening vector accepted at %0d, stamp %0d (push at %0d), flags %b",
          seen.transfer, seen.stamp, push_edge, seen.flags));
  require(sb.ready_of(p.id()) == 2 * n_sc - 1, $sformatf(
          "first cycle: %0d of %0d later vectors ready", sb.ready_of(p.id()), 2 * n_sc - 1));

  // With the enable low both start beats wait in their slices. The opening
  // vector is joined at the edge after the write that sets the enable again.
  apb_write(REG_CTRL, 32'h0);
  seen_vectors = sb.vectors_in;
  q = new_packet(n_sc, 1, 1, '{0, 0, 0, 0});
  push_packet(q);
  k = chan_tlast_cycles.size();
  queue_chan(q, full_rate());
  send_vector(q, 0, 0, 1'b0, 1'b0);
  wait_cycles(40);
  require(chan_tlast_cycles.size() == k && bb_model_held(1) == 1 && seen_vectors == sb.vectors_in,
          "first cycle: a start beat went ahead with the enable low");
  apb_write(REG_CTRL, 32'h1);
  enable_edge = apb_setup_cycle + 1;
  wait_chan_last(k, t);
  start = qr_ready_cycle(q, t);
  for (int unsigned sc = 1; sc < n_sc; sc++)
    send_vector(q, 0, sc, 1'b0, sc == n_sc - 1, (sc == 1) ? start : -1);
  drain();
  seen = sb.seen_of(q.id(), 0, 0);
  require(seen.stamp == enable_edge && seen.flags.not_ready, $sformatf(
          "enable: opening vector stamp %0d, enable set at %0d, flags %b", seen.stamp,
          enable_edge, seen.flags));
  require(sb.ready_of(q.id()) == n_sc - 1, "enable: the later vectors are not all ready");

  // flagged opening vectors with no beat, the wait running out before and
  // after the descriptor or the enable
  flagged_opening(n_sc, 10, 30, 1'b0);
  flagged_opening(n_sc, 100, 40, 1'b0);
  flagged_opening(n_sc, 10, 30, 1'b1);
  flagged_opening(n_sc, 100, 40, 1'b1);
  expect_count(BB_EV_APRIORI_ERROR, 4);
endtask

// A flagged opening vector with no a-priori beat, held for its descriptor or
// the enable. Its wait counts from its transfer t while it is held, so it is
// stamped with the later of t + W and the cycle of the push or enable write.
// The channel is sent once the vector has been joined, so the vector is not
// ready.
task automatic flagged_opening(input int unsigned n_sc, input int unsigned limit,
                               input int unsigned hold, input bit by_enable);
  bb_packet r;
  bb_seen_t seen;
  longint open_edge;
  longint expected;
  longint start;
  longint t;
  longint joined_before;
  int k;
  apb_write(REG_PRIOR_WAIT, limit);
  r = new_packet(n_sc, 1, 1, '{1, 0, 0, 0});
  joined_before = sb.vectors_in;
  if (by_enable) begin
    apb_write(REG_CTRL, 32'h0);
    push_packet(r);
  end
  send_vector(r, 0, 0, 1'b1, 1'b0);
  wait_cycles(hold);
  if (by_enable) apb_write(REG_CTRL, 32'h1);
  else push_packet(r);
  open_edge = apb_setup_cycle + 1;
  do @(negedge clk); while (sb.vectors_in == joined_before);
  k = chan_tlast_cycles.size();
  queue_chan(r, full_rate());
  wait_chan_last(k, t);
  start = qr_ready_cycle(r, t);
  for (int unsigned sc = 1; sc < n_sc; sc++)
    send_vector(r, 0, sc, 1'b0, sc == n_sc - 1, (sc == 1) ? start : -1);
  drain();
  seen     = sb.seen_of(r.id(), 0, 0);
  expected = seen.transfer + limit;
  if (open_edge > expected) expected = open_edge;
  $display("flagged opening vector, W %0d, held for the %s: taken at %0d, %s at %0d, stamp %0d",
           limit, by_enable ? "enable" : "descriptor", seen.transfer,
           by_enable ? "enable" : "push", open_edge, seen.stamp);
  require(seen.stamp == expected && seen.flags.apriori_err && !seen.flags.apriori_used &&
              seen.flags.not_ready, $sformatf(
          "flagged opening vector: stamp %0d, expected %0d, flags %b", seen.stamp, expected,
          seen.flags));
endtask

// push a descriptor that differs from the staged one only in its packet id
task automatic push_same_shape(input bb_packet p);
  int n;
  n = push_results.size();
  apb_write(REG_DESC_ID, 32'(p.id()));
  apb_write(REG_DESC_PUSH, 32'h1);
  if (push_results.size() <= n || push_results[n] == 0)
    fail($sformatf("model refused the descriptor of packet %0d", p.id()));
endtask

// A queue entry stays while eight later packets are pushed after it and six
// of them leave, so every tag of a counter would have gone round. The entry
// is finished on the data side and waits for its QR, which ends about 130
// cycles after its last channel beat. Each leaving packet sends its data
// first, so its channel is dropped, and all share one shape, so a push
// writes only the packet id.
task automatic test_queue_tag_reuse();
  bb_packet waiting;
  bb_packet later[8];
  bb_packet last;
  bb_pace slow;
  longint beats_before;
  longint t_waiting;
  longint t;
  longint start;
  int k;
  int m;

  // the waiting packet: data while its slow channel comes in
  waiting = new_packet(256, 1, 1, '{0, 0, 0, 0});
  slow = new(1, 1, 3, 3);
  push_packet(waiting);
  k = chan_tlast_cycles.size();
  beats_before = chan_beats;
  queue_chan(waiting, slow);
  do @(negedge clk); while (chan_beats == beats_before);
  foreach (later[n]) later[n] = new_packet(1, 2, 4, '{2, 1, 3, 0});
  push_packet(later[0]);
  push_same_shape(later[1]);
  push_same_shape(later[2]);
  queue_symbols(waiting, 0, 1, full_rate());
  for (int n = 0; n < 3; n++) begin
    queue_symbols(later[n], 0, 2, full_rate());
    queue_chan(later[n], full_rate());
  end
  wait_chan_last(k, t_waiting);
  require(rx_tlast_cycles.size() > 0 && rx_tlast_cycles[$] < t_waiting,
          "queue_tag_reuse: data of the first four packets not in before the channel ended");

  // three more leave while it waits
  wait_chan_last(k + 3, t);
  for (int n = 3; n < 6; n++) push_same_shape(later[n]);
  m = rx_tlast_cycles.size();
  for (int n = 3; n < 6; n++) queue_symbols(later[n], 0, 2, full_rate());
  do @(negedge clk); while (rx_tlast_cycles.size() < m + 6);
  wait_cycles(3);
  for (int n = 3; n < 6; n++) queue_chan(later[n], full_rate());
  wait_chan_last(k + 6, t);
  wait_cycles(2);

  // two more pushes, the second with the tag a counter would give the waiting one
  push_same_shape(later[6]);
  push_same_shape(later[7]);
  apb_check(REG_QUEUE_STATUS, 32'd3, "queue_tag_reuse: the waiting packet left too early");
  $display("queue_tag_reuse: eight pushes within %0d cycles of the last channel beat",
           cyc - t_waiting);

  // the last two and one more packet are detected
  queue_chan(later[6], full_rate());
  queue_chan(later[7], full_rate());
  wait_chan_last(k + 7, t);
  start = qr_ready_cycle(waiting, t_waiting) + 2 * longint'(later[6].n_sc) + 200;
  if (qr_ready_cycle(later[6], t) > start) start = qr_ready_cycle(later[6], t);
  queue_symbols(later[6], 0, 2, line_pace(), start);
  wait_chan_last(k + 8, t);
  start = start + 2 * longint'(later[7].n_sc) + 200;
  if (qr_ready_cycle(later[7], t) > start) start = qr_ready_cycle(later[7], t);
  queue_symbols(later[7], 0, 2, line_pace(), start);

  // The data of the two comes long after their banks are READY, so the first
  // one is overdue by then, and the last channel would take its bank. It goes
  // once their data is in.
  join_quiet();
  last = new_packet(32, 2, 4, '{4, 3, 2, 1});
  run_packet(last, chan_pace(), line_pace(), start);
  drain();

  require(sb.not_ready_of(waiting.id()) == waiting.n_sc,
          "queue_tag_reuse: the waiting packet's data was not all before its QR");
  for (int n = 0; n < 6; n++)
    require(sb.not_ready_of(later[n].id()) == 2,
            $sformatf("queue_tag_reuse: leaving packet %0d not all not ready", n));
  for (int n = 6; n < 8; n++)
    require(sb.ready_of(later[n].id()) == 2,
            $sformatf("queue_tag_reuse: packet %0d after the pushes not all ready", n));
  require(sb.ready_of(last.id()) == last.n_sc * last.n_sym,
          "queue_tag_reuse: the last packet is not all ready");
  apb_check(REG_QUEUE_STATUS, 32'd0, "queue_tag_reuse: QUEUE_STATUS at the end");
  expect_count(BB_EV_CHANNEL_DROP, 6);
  expect_count(BB_EV_PACKET_SKIPPED, 0);
  check_events();
endtask

`include "bb_tb_corner.svh"
`include "bb_tb_holes.svh"
`include "bb_tb_regs.svh"
`include "bb_tb_spec.svh"
`include "bb_tb_qam4096.svh"
`include "bb_tb_8rx.svh"
`include "bb_tb_length.svh"
`include "bb_tb_mmse.svh"
`include "bb_tb_stale.svh"
`include "bb_tb_give_up.svh"

// Every test runs in a process of its own, so that Verilator writes it as a
// coroutine of its own. Called directly, all the tests and their tasks are
// inlined into one C++ function that the compiler takes many minutes for.
task automatic run_test(input string name);
`ifdef BB_TB_REDUCED_TESTS
  // The reduced bench in Verilator holds only the tests that bb_tests.txt marks
  // reduced. The others would make most of its C++ and never run on it.
  case (name)
    "reduced":                  fork test_reduced(); join
    "reduced_reset_mid_packet": fork test_reset_mid_packet(); join
    "coverage_holes_reduced":   fork test_coverage_holes(); join
    "qam4096_reduced":          fork test_qam4096_apriori(); join
    "queue_stale_data_reduced", "queue_stale_missed_reduced", "prior_skipped_beat_reduced":
    fork run_stale_test(name); join
    "bank_give_up_reduced", "bank_give_up_on_time_reduced", "bank_give_up_late_ahead_reduced":
    fork run_give_up_test(name); join
    default:
    if (name.len() > 13 && name.substr(0, 12) == "queue_random_") fork test_queue_random(); join
    else $fatal(1, "FAIL: test %s is not built into this bench", name);
  endcase
`else
  case (name)
    "qpsk_4x2":         fork test_qpsk_4x2(); join
    "back_to_back":     fork test_back_to_back(); join
    "full_rate_4096":   fork test_full_rate_4096(); join
    "qr_time":          fork test_qr_time(); join
    "reset_mid_packet": fork test_reset_mid_packet(); join
    "reduced_reset_mid_packet": fork test_reset_mid_packet(); join
    "random_init":      fork test_random_init(); join
    "stall_tolerance":  fork test_stall_tolerance(); join
    "apriori":          fork test_apriori(); join
    "errors":           fork test_errors(); join
    "all_modulations":  fork test_all_modulations(); join
    "accuracy":         fork test_accuracy(); join
    "prior_wait":       fork test_prior_wait(); join
    "queue_tag_reuse":  fork test_queue_tag_reuse(); join
    "reduced":          fork test_reduced(); join
    "first_cycle":      fork test_first_cycle(); join
    "rank_deficient":   fork test_rank_deficient(); join
    "saturation":       fork test_saturation(); join
    "ties":             fork test_ties(); join
    "shape_switch":     fork test_shape_switch(); join
    "coverage_holes":   fork test_coverage_holes(); join
    "registers":        fork test_registers(); join
    "events":           fork test_events(); join
    "event_timing":     fork test_event_timing(); join
    "settings_swap":    fork test_settings_swap(); join
    "enable":           fork test_enable(); join
    "tuser_unchecked":  fork test_tuser_unchecked(); join
    "settings_bank_wait": fork test_settings_bank_wait(); join
    "coverage_holes_reduced": fork test_coverage_holes(); join
    "qam4096_shapes":   fork test_qam4096_shapes(); join
    "qam4096_multiuser": fork test_qam4096_multiuser(); join
    "full_rate_qam4096": fork test_full_rate_qam4096(); join
    "qam4096_apriori":  fork test_qam4096_apriori(); join
    "qam4096_reduced":  fork test_qam4096_apriori(); join
    "qam4096_saturation": fork test_qam4096_saturation(); join
    "qam4096_ties":     fork test_qam4096_ties(); join
    "g_max":            fork test_g_max(); join
    "desc_codes":       fork test_desc_codes(); join
    "rx8_shapes":       fork test_rx8_shapes(); join
    "rx_alternate":     fork test_rx_alternate(); join
    "full_rate_8x4":    fork test_full_rate_8x4(); join
    "qr_time_8rx":      fork test_qr_time_8rx(); join
    "rx8_rank_deficient": fork test_rx8_rank_deficient(); join
    "rx8_saturation":   fork test_rx8_saturation(); join
    "absent_entries":   fork test_absent_entries(); join
    "rx8_reset_half_column": fork test_rx8_reset_half_column(); join
    "rx8_group_check":  fork test_rx8_group_check(); join
    "rx8_channel_length": fork test_rx8_channel_length(); join
    "antenna_codes":    fork test_antenna_codes(); join
    "apriori_8x4":      fork test_apriori_8x4(); join
    "mixed_8x4_50db":   fork test_mixed_8x4_50db(); join
    "rx8_corner_rank_deficient": fork test_rx8_corner_rank_deficient(); join
    "rx8_corner_saturation": fork test_rx8_corner_saturation(); join
    "qam4096_rx8_mixed": fork test_qam4096_rx8_mixed(); join
    "mmse_shapes":      fork test_mmse_shapes(); join
    "mmse_alternate":   fork test_mmse_alternate(); join
    "mmse_zero_column": fork test_mmse_zero_column(); join
    "mmse_ties":        fork test_mmse_ties(); join
    "mmse_rank_deficient": fork test_mmse_rank_deficient(); join
    "mmse_saturation":  fork test_mmse_saturation(); join
    "mmse_qr_time":     fork test_mmse_qr_time(); join
    "mmse_full_rate_8x4": fork test_mmse_full_rate_8x4(); join
    "mmse_reset_mid_packet": fork test_mmse_reset_mid_packet(); join
    "mmse_apriori_8x4": fork test_mmse_apriori_8x4(); join
    "mmse_desc_bit":    fork test_mmse_desc_bit(); join
    "deadline_edge", "deadline_edge_skip", "event_order", "queue_leave", "queue_leave_skip",
    "event_edges", "prior_wrap", "prior_wait_write",
    "time_wide", "reset_held", "deadline_push",
    "framing_same_edge", "time_wrap", "index_not_ready": fork run_spec_test(name); join
    "queue_stale_data", "queue_stale_missed", "queue_stale_data_reduced",
    "queue_stale_missed_reduced", "prior_late_beat", "prior_late_beat_reset",
    "prior_later_packet", "join_wait_keep", "prior_skipped_beat",
    "prior_skipped_beat_reduced": fork run_stale_test(name); join
    "bank_give_up", "bank_give_up_reduced", "bank_give_up_keep", "bank_wait_open",
    "bank_give_up_deadline", "bank_give_up_no_miss", "bank_give_up_enable", "bank_give_up_drop",
    "bank_give_up_stale", "bank_give_up_long", "bank_give_up_on_time",
    "bank_give_up_on_time_reduced", "bank_give_up_late_ahead",
    "bank_give_up_late_ahead_reduced": fork run_give_up_test(name); join
    // random_<suffix>: one seed of the random test, the seed from +SEED
    default:
    if (name.len() > 13 && name.substr(0, 12) == "queue_random_") fork test_queue_random(); join
    else if (name.len() > 7 && name.substr(0, 6) == "random_") fork test_random(); join
    else $fatal(1, "FAIL: unknown test %s", name);
  endcase
`endif
endtask
