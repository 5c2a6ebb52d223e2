// Channel length errors of eight-antenna packets, included in the testbench module

// a beat dressed as the start of another packet
function automatic void start_shape(input bb_beat beat, input bb_packet other);
  bb_chan_user_t user;
  user            = bb_chan_user_t'(beat.user[$bits(bb_chan_user_t)-1:0]);
  user.group      = 1'b0;
  user.column     = '0;
  user.subcarrier = '0;
  user.pkt_id     = other.desc.pkt_id;
  beat.user       = 33'(user);
endfunction

function automatic void flip_group(input bb_beat beat);
  bb_chan_user_t user;
  user       = bb_chan_user_t'(beat.user[$bits(bb_chan_user_t)-1:0]);
  user.group = !user.group;
  beat.user  = 33'(user);
endfunction

// One faulty packet and a normal one behind it, both pushed before the
// faulty channel is sent, so that a dropped beat taken as a start would
// find the second descriptor.
task automatic length_case(input string what, input string outcome, input bb_packet p,
                           input bb_beat beats[$], input int unsigned kept,
                           input bb_packet following, inout longint length_errors);
  int k;
  longint t;
  require(channel_outcome_name(p.desc, beats) == outcome,
          $sformatf("%s: the beats make %s, not %s", what, channel_outcome_name(p.desc, beats),
                    outcome));
  push_packet(p);
  push_packet(following);

  k = chan_tlast_cycles.size();
  foreach (beats[n]) u_chan_src.push(beats[n]);
  wait_chan_last(k, t);
  queue_symbols(p, 0, p.n_sym, line_pace(), qr_ready_cycle(p, t));

  queue_chan(following, chan_pace());
  wait_chan_last(k + 1, t);
  queue_symbols(following, 0, following.n_sym, line_pace(), qr_ready_cycle(following, t));
  drain();

  $display("%s: %0d ready, %0d not ready of %0d, then %0d ready of %0d", what,
           sb.ready_of(p.id()), sb.not_ready_of(p.id()), p.n_sc * p.n_sym,
           sb.ready_of(following.id()), following.n_sc * following.n_sym);
  require(sb.ready_of(p.id()) == kept * p.n_sym &&
              sb.not_ready_of(p.id()) == (p.n_sc - kept) * p.n_sym,
          $sformatf("%s: expected %0d subcarriers kept", what, kept));
  require(sb.ready_of(following.id()) == following.n_sc * following.n_sym &&
              sb.not_ready_of(following.id()) == 0,
          $sformatf("%s: the packet after it is not whole", what));
  length_errors++;
  expect_count(BB_EV_CHANNEL_LENGTH, length_errors);
  expect_count(BB_EV_FRAMING_DROP, 0);
  expect_count(BB_EV_CHANNEL_DROP, 0);
  expect_count(BB_EV_PACKET_SKIPPED, 0);
  cover_channel_length(p.desc, beats);
endtask

task automatic test_rx8_channel_length();
  bb_packet p;
  bb_packet following;
  bb_beat beats[$];
  int unsigned n_sc;
  int unsigned cut;
  int unsigned total;
  longint length_errors;
  n_sc          = arg("NSC", 12);
  length_errors = 0;
  cover_declare_channel();

  // early TLAST on group 1 of column 1, so subcarrier cut ends short
  cut       = n_sc / 2;
  p         = new_packet(n_sc, 2, 3, '{1, 2, 0, 0}, -1.0, 8);
  following = new_packet(n_sc, 2, 2, '{3, 1, 0, 0}, -1.0, 8);
  p.chan_beats(beats, rng, chan_pace(), 6 * cut + 3);
  length_case("8x3, TLAST after column 1 of a subcarrier", "early_tlast", p, beats, cut, following,
              length_errors);

  // early TLAST on a group-0 beat, inside a column
  cut       = n_sc / 2 - 1;
  p         = new_packet(n_sc, 2, 2, '{0, 3, 0, 0}, -1.0, 8);
  following = new_packet(n_sc, 1, 4, '{2, 2, 1, 0}, -1.0, 8);
  beats.delete();
  p.chan_beats(beats, rng, chan_pace(), 4 * cut);
  length_case("8x2, TLAST on group 0 of column 0", "early_tlast", p, beats, cut, following,
              length_errors);

  p         = new_packet(n_sc, 2, 4, '{1, 0, 2, 1}, -1.0, 8);
  following = new_packet(n_sc, 2, 1, '{4, 0, 0, 0}, -1.0, 8);
  total     = p.chan_total();
  beats.delete();
  p.chan_beats(beats, rng, full_rate(), total - 2);
  length_case("8x4, TLAST on group 0 of the last column", "early_tlast", p, beats, n_sc - 1,
              following, length_errors);

  // early TLAST at the end of a whole subcarrier, and on the first beat
  cut       = n_sc / 3;
  p         = new_packet(n_sc, 2, 1, '{5, 0, 0, 0}, -1.0, 8);
  following = new_packet(n_sc, 2, 3, '{0, 1, 2, 0}, -1.0, 8);
  beats.delete();
  p.chan_beats(beats, rng, chan_pace(), 2 * cut - 1);
  length_case("8x1, TLAST after a whole subcarrier", "early_tlast", p, beats, cut, following,
              length_errors);

  p         = new_packet(n_sc, 1, 2, '{2, 1, 0, 0}, -1.0, 8);
  following = new_packet(n_sc, 1, 2, '{1, 3, 0, 0}, -1.0, 8);
  beats.delete();
  p.chan_beats(beats, rng, chan_pace(), 0);
  length_case("8x2, TLAST on the first beat", "early_tlast", p, beats, 0, following, length_errors);

  // late TLAST, one beat over
  p         = new_packet(n_sc, 2, 2, '{3, 0, 0, 0}, -1.0, 8);
  following = new_packet(n_sc, 2, 4, '{0, 0, 1, 1}, -1.0, 8);
  beats.delete();
  p.chan_beats(beats, rng, chan_pace(), -1, 1);
  length_case("8x2, TLAST one beat late", "late_tlast", p, beats, n_sc, following, length_errors);

  // The first beat over looks like the start of the packet behind it and must
  // be dropped with the rest.
  p         = new_packet(n_sc, 2, 3, '{2, 4, 1, 0}, -1.0, 8);
  following = new_packet(n_sc, 1, 3, '{1, 1, 5, 0}, -1.0, 8);
  total     = p.chan_total();
  beats.delete();
  p.chan_beats(beats, rng, full_rate(), -1, 3);
  start_shape(beats[total], following);
  length_case("8x3, TLAST three beats late, a start beat among them", "late_tlast", p, beats,
              n_sc, following, length_errors);

  // group 0 where group 1 of column 1 is due
  cut       = n_sc / 2;
  p         = new_packet(n_sc, 2, 2, '{1, 1, 0, 0}, -1.0, 8);
  following = new_packet(n_sc, 2, 2, '{2, 0, 0, 0}, -1.0, 8);
  beats.delete();
  p.chan_beats(beats, rng, chan_pace());
  flip_group(beats[4 * cut + 3]);
  length_case("8x2, group 0 in the place of group 1", "group_mismatch", p, beats, cut, following,
              length_errors);

  // group 1 where group 0 of column 2 is due, then a start beat
  cut       = n_sc / 2 + 1;
  p         = new_packet(n_sc, 2, 3, '{0, 2, 3, 0}, -1.0, 8);
  following = new_packet(n_sc, 2, 4, '{3, 2, 1, 0}, -1.0, 8);
  beats.delete();
  p.chan_beats(beats, rng, full_rate());
  flip_group(beats[6 * cut + 4]);
  start_shape(beats[6 * cut + 5], following);
  length_case("8x3, group 1 in the place of group 0, a start beat after it", "group_mismatch",
              p, beats, cut, following, length_errors);
endtask
