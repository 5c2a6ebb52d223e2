// Stale descriptors in a full queue and a-priori beats of other packets, included in the testbench module

// an event count of the block, which the model must give as well where it keeps one
task automatic expect_event(input int code, input longint expected);
  int model;
  model = model_events(code);
  if (model >= 0 && longint'(model) != expected)
    fail($sformatf("%s: the model counts %0d, the test expects %0d", event_names[code], model,
                   expected));
  expect_count(code, expected);
endtask

// A full queue of 4x1 QPSK descriptors 0xD0 upwards, two subcarriers and
// one symbol each, that no channel will ever reach. With_data sends each
// one's vectors, which are finished not ready. Otherwise their deadlines
// pass with nothing sent.
task automatic fill_stale(input bit with_data, ref bb_packet stale[$]);
  int unsigned depth;
  longint deadline;
  depth    = CFG.desc_depth;
  next_id  = 8'hD0;
  deadline = cyc + 80 * depth + 100;
  stale.delete();
  for (int unsigned n = 0; n < depth; n++) begin
    stale.push_back(new_packet(2, 1, 1, '{0, 0, 0, 0}));
    if (!with_data) stale[n].desc.deadline = 64'(deadline);
    push_packet(stale[n]);
  end

  if (with_data) begin
    foreach (stale[n]) queue_symbols(stale[n], 0, 1, full_rate());
    join_quiet();
    expect_event(BB_EV_NOT_READY, 2 * depth);
  end else begin
    require(cyc < deadline, $sformatf("stale queue: pushes ended at %0d, after the deadline %0d",
                                      cyc, deadline));
    wait_until_cycle(deadline + 10);
    expect_event(BB_EV_DEADLINE_MISS, depth);
  end
  expect_event(BB_EV_PACKET_SKIPPED, 0);
  apb_check(REG_QUEUE_STATUS, 32'(depth), "stale queue: QUEUE_STATUS before the push");
endtask

// 35. A push into a queue full of stale descriptors evicts the oldest, 0xD0.
// The channel of the pushed packet 0xDF skips the rest, and its data is
// detected. Without the eviction the push overflows, the channel is dropped
// for framing and the data waits for good (with_data) or is dropped.
task automatic test_queue_stale(input bit with_data);
  bb_packet stale[$];
  bb_packet late;
  bit accepted;
  longint t;
  int k;
  int unsigned depth;
  depth = CFG.desc_depth;
  fill_stale(with_data, stale);

  next_id = 8'hDF;
  late    = new_packet(3, 1, 2, '{0, 0, 0, 0});
  push_desc(late.desc, accepted);
  require(accepted, "stale queue: the model refused the push of 0xDF");
  wait_cycles(4);
  apb_check(REG_QUEUE_STATUS, 32'(depth), "stale queue: QUEUE_STATUS after the push");
  expect_event(BB_EV_QUEUE_OVERFLOW, 0);
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  apb_check(REG_LAST_EVENT, {16'h0, 8'hD0, 8'(BB_EV_PACKET_SKIPPED)},
            "stale queue: LAST_EVENT after the push");

  // the channel start skips the other stale descriptors
  k = chan_tlast_cycles.size();
  queue_chan(late, full_rate());
  wait_chan_last(k, t);
  wait_cycles(10);
  expect_event(BB_EV_PACKET_SKIPPED, depth);
  expect_event(BB_EV_FRAMING_DROP, 0);
  apb_check(REG_QUEUE_STATUS, with_data ? 32'd1 : 32'(depth),
            "stale queue: QUEUE_STATUS after the channel of 0xDF");

  // without data the opening vector skips them too, and they leave
  queue_symbols(late, 0, 1, full_rate(), qr_ready_cycle(late, t));
  drain();
  $display("stale queue: 0xDF ready %0d, not ready %0d of 3", sb.ready_of(late.id()),
           sb.not_ready_of(late.id()));
  require(sb.ready_of(late.id()) == 3 && sb.not_ready_of(late.id()) == 0,
          "stale queue: the vectors of 0xDF are not all ready");
  expect_event(BB_EV_PACKET_SKIPPED, with_data ? depth : 2 * depth - 1);
  expect_event(BB_EV_QUEUE_OVERFLOW, 0);
  expect_event(BB_EV_FRAMING_DROP, 0);
  expect_event(BB_EV_DEADLINE_MISS, with_data ? 0 : depth);
  apb_check(REG_QUEUE_STATUS, 32'd0, "stale queue: QUEUE_STATUS at the end");
endtask

// SETTINGS in extrinsic mode, so an LLR shows which a-priori beat its vector took
task automatic late_beat_settings(input int unsigned wait_cycles);
  write_settings(settings_word(0, 1, 2, 127, 2));
  apb_write(REG_PRIOR_WAIT, 32'(wait_cycles));
endtask

// 36. Packets A and B, 4x2, three subcarriers, symbol 1 flagged. The beat of
// A's vector (1,2) comes about 30 cycles after A's last vector, which went
// alone at PRIOR_WAIT = 4. B's first flagged vector must drop it as older,
// because A is finished, and B's vectors must take B's own beats. With
// with_reset the block is reset while the decoder presents the late beat,
// which it takes in the first cycle after the reset.
task automatic prior_late_run(input bit with_reset);
  bb_packet a;
  bb_packet b;
  longint t;
  longint last_vector;
  longint late_taken;
  int k;
  longint beats_before;
  a = new_packet(3, 2, 2, '{0, 0, 0, 0});
  b = new_packet(3, 2, 2, '{0, 0, 0, 0});
  late_beat_settings(4);
  push_packet(a);
  if (!with_reset) push_packet(b);
  k = chan_tlast_cycles.size();
  queue_chan(a, full_rate());
  if (!with_reset) queue_chan(b, full_rate());
  wait_chan_last(k + (with_reset ? 0 : 1), t);

  // A, the beat of (1,2) missing
  queue_symbols(a, 0, 1, full_rate(), qr_ready_cycle(b, t));
  queue_symbols(a, 1, 1, full_rate(), -1, 1'b1);
  send_prior(a, 1, 0);
  send_prior(a, 1, 1);
  join_quiet();
  last_vector = vector_join_cycle;

  // the late beat
  beats_before = prior_beats;
  wait_until_cycle(last_vector + 30);
  send_prior(a, 1, 2);
  if (with_reset) begin
    do_reset(4);
    late_beat_settings(4);
    push_packet(b);
    k = chan_tlast_cycles.size();
    queue_chan(b, full_rate());
    wait_chan_last(k, t);
  end
  do @(negedge clk); while (prior_beats == beats_before);
  late_taken = cyc;
  $display("late beat of A taken in cycle %0d, A's last vector joined at %0d%s", late_taken,
           last_vector, with_reset ? " before the reset" : "");

  // B with its own beats
  queue_symbols(b, 0, 1, full_rate(), with_reset ? qr_ready_cycle(b, t) : -1);
  queue_symbols(b, 1, 1, full_rate(), -1, 1'b1);
  queue_prior(b, 1, 1, full_rate());
  drain();

  if (!with_reset) begin
    expect_prior_flags(a, 1, 0, 1'b1);
    expect_prior_flags(a, 1, 1, 1'b1);
    expect_prior_flags(a, 1, 2, 1'b0);
    require(sb.ready_of(a.id()) == 6, "late beat: A is not all ready");
  end
  for (int unsigned sc = 0; sc < 3; sc++) expect_prior_flags(b, 1, sc, 1'b1);
  require(sb.ready_of(b.id()) == 6, "late beat: B is not all ready");
  require(prior_beats == 6, $sformatf("late beat: %0d a-priori beats taken, expected 6",
                                      prior_beats));
  expect_event(BB_EV_APRIORI_ERROR, with_reset ? 1 : 2);
  apb_check(REG_LAST_EVENT, {16'h0, 8'(b.id()), 8'(BB_EV_APRIORI_ERROR)},
            "late beat: LAST_EVENT names B for the dropped beat");
endtask

// 37. Beats of other packets against A's flagged vectors. Symbol 1 keeps the
// same-packet outcomes: equal, an older beat dropped, a newer beat that
// sends the vector alone. In symbol 2 a beat of packet 0x77, which is not
// queued, is dropped as older, and B's first beat, which comes before A's
// symbol ends, is newer than A's last two vectors. B then takes it.
task automatic test_prior_later_packet();
  bb_packet a;
  bb_packet b;
  bb_beat stray;
  longint t;
  int k;
  a = new_packet(3, 3, 2, '{0, 0, 0, 0});
  b = new_packet(3, 2, 2, '{0, 0, 0, 0});
  late_beat_settings(8);
  push_packet(a);
  push_packet(b);
  k = chan_tlast_cycles.size();
  queue_chan(a, full_rate());
  queue_chan(b, full_rate());
  wait_chan_last(k + 1, t);

  // beats in the decoder's order
  send_prior(a, 1, 0);
  send_prior(a, 1, 0);
  send_prior(a, 1, 2);
  stray = a.prior_beat(rng, 3, 3, 0);
  stray.user[31:24] = 8'h77;
  u_prior_src.push(stray);
  send_prior(a, 2, 0);
  for (int unsigned sc = 0; sc < 3; sc++) send_prior(b, 1, sc);

  queue_symbols(a, 0, 1, full_rate(), qr_ready_cycle(b, t));
  queue_symbols(a, 1, 2, full_rate(), -1, 1'b1);
  queue_symbols(b, 0, 1, full_rate());
  queue_symbols(b, 1, 1, full_rate(), -1, 1'b1);
  drain();

  expect_prior_flags(a, 1, 0, 1'b1);
  expect_prior_flags(a, 1, 1, 1'b0);
  expect_prior_flags(a, 1, 2, 1'b1);
  expect_prior_flags(a, 2, 0, 1'b1);
  expect_prior_flags(a, 2, 1, 1'b0);
  expect_prior_flags(a, 2, 2, 1'b0);
  for (int unsigned sc = 0; sc < 3; sc++) expect_prior_flags(b, 1, sc, 1'b1);
  require(sb.ready_of(a.id()) == 9 && sb.ready_of(b.id()) == 6,
          "later packet: A or B is not all ready");
  require(prior_beats == 8, $sformatf("later packet: %0d a-priori beats taken, expected 8",
                                      prior_beats));
  expect_event(BB_EV_APRIORI_ERROR, 5);
endtask

// 38. A full queue whose head P0 missed its deadline before any channel
// start, and three descriptors that never come (0xD0 to 0xD3, or 0xC0 to
// 0xC3 with by_prior). P0's opening vector waits
// at the join, for the enable (by_prior clear) or for its a-priori beat
// under a long PRIOR_WAIT, and a push meanwhile must be refused. Once the
// vector is joined, P0's data finishes and the next push evicts it.
task automatic join_wait_run(input bit by_prior);
  bb_packet waiting;
  bb_packet later[3];
  bb_packet pushed;
  bit accepted;
  longint deadline;
  string what;
  what = by_prior ? "prior wait" : "enable low";
  next_id  = by_prior ? 8'hC0 : 8'hD0;
  deadline = cyc + 100;
  waiting  = new_packet(2, 1, 1, '{0, 0, 0, 0});
  waiting.desc.deadline = 64'(sb.stamp_of(deadline));
  push_packet(waiting);
  foreach (later[n]) begin
    later[n] = new_packet(2, 1, 1, '{0, 0, 0, 0});
    push_packet(later[n]);
  end
  pushed = new_packet(2, 1, 1, '{0, 0, 0, 0});
  wait_until_cycle(deadline + 10);
  expect_count(BB_EV_DEADLINE_MISS, 1);

  if (by_prior) apb_write(REG_PRIOR_WAIT, 32'd400);
  else apb_write(REG_CTRL, 32'h0);
  send_vector(waiting, 0, 0, by_prior, 1'b0);
  send_vector(waiting, 0, 1, 1'b0, 1'b1);
  wait_cycles(30);
  require(vector_join_cycle < 0, $sformatf("%s: P0's opening vector did not wait", what));
  push_desc(pushed.desc, accepted);
  require(!accepted, $sformatf("%s: the model took a push while P0's opening vector waits",
                               what));
  wait_cycles(4);
  expect_event(BB_EV_QUEUE_OVERFLOW, 1);
  expect_event(BB_EV_PACKET_SKIPPED, 0);
  apb_check(REG_QUEUE_STATUS, 32'd4, {what, ": full queue after the refused push"});

  if (by_prior) send_prior(waiting, 0, 0);
  else apb_write(REG_CTRL, 32'h1);
  drain();
  require(sb.not_ready_of(waiting.id()) == 2, $sformatf("%s: P0's vectors not all not ready",
                                                       what));
  if (by_prior) expect_prior_flags(waiting, 0, 0, 1'b1);
  push_desc(pushed.desc, accepted);
  require(accepted, $sformatf("%s: the model refused the push once P0's data finished", what));
  wait_cycles(4);
  expect_event(BB_EV_QUEUE_OVERFLOW, 1);
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  expect_event(BB_EV_NOT_READY, 2);
  expect_event(BB_EV_APRIORI_ERROR, 0);
  apb_check(REG_LAST_EVENT, {16'h0, 8'(waiting.id()), 8'(BB_EV_PACKET_SKIPPED)},
            {what, ": LAST_EVENT names the evicted P0"});
  apb_check(REG_QUEUE_STATUS, 32'd4, {what, ": full queue after the eviction"});
  drain();
  check_events();
endtask

task automatic test_join_wait_keep();
  join_wait_run(1'b0);
  restart();
  vector_join_cycle = -1;
  join_wait_run(1'b1);
endtask

// 39. X and B, 4x2 with three subcarriers, READY. The decoder sends X's
// three beats, and X's data never comes. B's three flagged vectors follow
// with B's beats behind X's. X's beats are older at B's opening vector,
// which skips X, so they are dropped alone and B's vectors join their own.
task automatic test_prior_skipped_beat();
  bb_packet x;
  bb_packet b;
  longint t;
  int k;
  next_id = 8'hE9;
  x = new_packet(3, 1, 2, '{0, 0, 0, 0});
  b = new_packet(3, 1, 2, '{0, 0, 0, 0});
  late_beat_settings(20);
  push_packet(x);
  push_packet(b);
  k = chan_tlast_cycles.size();
  queue_chan(x, full_rate());
  queue_chan(b, full_rate());
  wait_chan_last(k + 1, t);
  wait_until_cycle(qr_ready_cycle(b, t));

  for (int unsigned sc = 0; sc < 3; sc++) send_prior(x, 0, sc);
  do @(negedge clk); while (prior_beats < 2);
  wait_cycles(4);
  queue_symbols(b, 0, 1, full_rate(), -1, 1'b1);
  for (int unsigned sc = 0; sc < 3; sc++) send_prior(b, 0, sc);
  drain();

  for (int unsigned sc = 0; sc < 3; sc++) expect_prior_flags(b, 0, sc, 1'b1);
  require(sb.ready_of(b.id()) == 3, "skipped beat: B is not all ready");
  require(prior_beats == 6, $sformatf("skipped beat: %0d a-priori beats taken, expected 6",
                                      prior_beats));
  expect_event(BB_EV_APRIORI_ERROR, 3);
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  apb_check(REG_LAST_EVENT, {16'h0, 8'(x.id()), 8'(BB_EV_PACKET_SKIPPED)},
            "skipped beat: LAST_EVENT names X, skipped after its beats were dropped");
endtask

task automatic run_stale_test(input string name);
  case (name)
    "queue_stale_data", "queue_stale_data_reduced": fork test_queue_stale(1'b1); join
    "queue_stale_missed", "queue_stale_missed_reduced": fork test_queue_stale(1'b0); join
    "prior_late_beat": fork prior_late_run(1'b0); join
    "prior_late_beat_reset": fork prior_late_run(1'b1); join
    "prior_later_packet": fork test_prior_later_packet(); join
    "join_wait_keep": fork test_join_wait_keep(); join
    "prior_skipped_beat", "prior_skipped_beat_reduced": fork test_prior_skipped_beat(); join
    default: $fatal(1, "FAIL: unknown test %s", name);
  endcase
endtask
