// Packets for the cases the other tests leave out, included in the testbench module

task automatic holes_phase(input string name);
  $display("phase %s at cycle %0d", name, cyc);
endtask

task automatic read_count(input int code, output longint value);
  logic [31:0] word;
  apb_read(REG_COUNT0 + 12'(4 * code), word);
  value = longint'(word);
endtask

// channel TLASTs up to index k, or the cycle limit; returns whether they came
task automatic wait_chan_last_by(input int k, input longint limit, output bit arrived);
  do @(negedge clk); while (chan_tlast_cycles.size() <= k && cyc < limit);
  arrived = chan_tlast_cycles.size() > k;
endtask

task automatic test_coverage_holes();
  bb_packet skipped;
  bb_packet taken;
  bb_packet errored;
  bb_packet single[2];
  bb_packet absent;
  bb_packet first;
  bb_packet second;
  bb_desc_t bad;
  int unsigned mods[BB_STREAMS];
  bit accepted;
  bit arrived;
  longint t;
  longint t_skipped;
  longint t_taken;
  longint t_first;
  longint t_second;
  longint start;
  longint count_before;
  longint count_after;
  longint index_before;
  longint beats_before;
  int k;
  int unsigned wide;
  int unsigned middle;

  // the product sizes, cut to the subcarriers of a smaller build
  wide   = (CFG.subcarriers < 32) ? CFG.subcarriers : 32;
  middle = (CFG.subcarriers < 24) ? CFG.subcarriers : 24;

  // A READY bank whose data side is skipped is released unread. Both
  // channels go in first, so each packet holds a bank.
  holes_phase("ready_bank_skipped");
  skipped = new_packet(16, 1, 2, '{1, 0, 0, 0});
  taken   = new_packet(16, 2, 2, '{0, 2, 0, 0});
  read_count(BB_EV_PACKET_SKIPPED, count_before);
  push_packet(skipped);
  push_packet(taken);
  k = chan_tlast_cycles.size();
  queue_chan(skipped, chan_pace());
  queue_chan(taken, chan_pace());
  wait_chan_last(k, t_skipped);
  wait_chan_last(k + 1, t_taken);
  start = qr_ready_cycle(taken, t_taken);
  if (qr_ready_cycle(skipped, t_skipped) > start) start = qr_ready_cycle(skipped, t_skipped);
  queue_symbols(taken, 0, taken.n_sym, line_pace(), start);
  drain();
  read_count(BB_EV_PACKET_SKIPPED, count_after);
  require(count_after - count_before == 1, $sformatf(
          "ready_bank_skipped: PACKET_SKIPPED grew by %0d, expected 1", count_after - count_before));
  require(sb.ready_of(taken.id()) == taken.n_sc * taken.n_sym,
          "ready_bank_skipped: the opened packet is not all ready");
  require(sb.ready_of(skipped.id()) + sb.not_ready_of(skipped.id()) == 0,
          "ready_bank_skipped: the skipped packet gave output");
  apb_check(REG_QUEUE_STATUS, 32'd0, "ready_bank_skipped: QUEUE_STATUS");

  // The opening vector is joined while the channel still comes in, so it is
  // not ready. The rest of the symbol is past N_sc and reaches the bank only
  // after it is READY, so the bank is released without a read.
  holes_phase("ready_bank_index_errors");
  random_mods(4, mods);
  errored = new_packet(wide, 1, 4, mods);
  index_before = sb.index_err_out;
  push_packet(errored);
  k = chan_tlast_cycles.size();
  beats_before = chan_beats;
  queue_chan(errored, chan_pace());
  do @(negedge clk); while (chan_beats == beats_before);
  send_vector(errored, 0, 0, 1'b0, 1'b0);
  wait_chan_last(k, t);
  for (int unsigned sc = wide; sc < wide + 3; sc++)
    send_vector(errored, 0, sc, 1'b0, sc == wide + 2, (sc == wide) ? qr_ready_cycle(errored, t) : -1);
  drain();
  require(sb.seen_of(errored.id(), 0, 0).flags.not_ready,
          "ready_bank_index_errors: the opening vector was ready");
  require(sb.index_err_out - index_before == 3, $sformatf(
          "ready_bank_index_errors: %0d index errors, expected 3", sb.index_err_out - index_before));
  apb_check(REG_QUEUE_STATUS, 32'd0, "ready_bank_index_errors: QUEUE_STATUS");

  // Both banks must be free again: the second channel has to go in while
  // the first packet's data has not started.
  holes_phase("banks_free_again");
  first  = new_packet(middle, 1, 4, '{0, 1, 2, 3});
  second = new_packet(middle, 1, 3, '{3, 2, 1, 0});
  push_packet(first);
  push_packet(second);
  k = chan_tlast_cycles.size();
  queue_chan(first, full_rate());
  queue_chan(second, full_rate());
  wait_chan_last_by(k + 1, cyc + 2000, arrived);
  require(arrived, "banks_free_again: the second channel waited for a bank");
  if (!arrived) return;
  wait_chan_last(k, t_first);
  wait_chan_last(k + 1, t_second);
  queue_symbols(first, 0, 1, line_pace(), qr_ready_cycle(first, t_first));
  queue_symbols(second, 0, 1, line_pace(), qr_ready_cycle(second, t_second));
  drain();
  require(sb.ready_of(first.id()) == middle && sb.ready_of(second.id()) == middle,
          "banks_free_again: the two packets are not all ready");

  // symbols of one vector, so the opening vector carries TLAST
  holes_phase("one_vector_symbol");
  random_mods(4, mods);
  single[0] = new_packet(1, 3, 4, mods);
  single[1] = new_packet(1, 1, 2, '{4, 1, 0, 0});
  foreach (single[n]) begin
    run_packet(single[n], full_rate(), line_pace(), start);
    drain();
    require(sb.ready_of(single[n].id()) == single[n].n_sym, $sformatf(
            "one_vector_symbol: %0d of %0d vectors of packet %0d ready",
            sb.ready_of(single[n].id()), single[n].n_sym, single[n].id()));
  end
  apb_check(REG_QUEUE_STATUS, 32'd0, "one_vector_symbol: QUEUE_STATUS");

  // a code above 5 is refused on a present stream and ignored on an absent one
  holes_phase("invalid_modulation");
  read_count(BB_EV_DESC_INVALID, count_before);
  absent = new_packet(16, 2, 2, '{2, 4, 0, 0});
  bad = absent.desc;
  bad.n_streams = 3'd4;
  bad.mods[2] = 3'd1;
  bad.mods[3] = 3'd7;
  push_desc(bad, accepted);
  require(!accepted, "invalid_modulation: the model took code 7 on stream 3");
  bad.n_streams = 3'd3;
  bad.mods[2] = 3'd6;
  push_desc(bad, accepted);
  require(!accepted, "invalid_modulation: the model took code 6 on stream 2");
  apb_check(REG_QUEUE_STATUS, 32'd0, "invalid_modulation: QUEUE_STATUS after refused pushes");
  read_count(BB_EV_DESC_INVALID, count_after);
  require(count_after - count_before == 2, $sformatf(
          "invalid_modulation: DESC_INVALID grew by %0d, expected 2", count_after - count_before));
  absent.desc.mods[2] = 3'd6;
  absent.desc.mods[3] = 3'd7;
  run_packet(absent, chan_pace(), line_pace(), start);
  drain();
  require(sb.ready_of(absent.id()) == absent.n_sc * absent.n_sym,
          "invalid_modulation: the packet with codes above 5 on absent streams is not all ready");
  read_count(BB_EV_DESC_INVALID, count_after);
  require(count_after - count_before == 2, "invalid_modulation: codes on absent streams raised DESC_INVALID");
endtask
