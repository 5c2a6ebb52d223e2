// Edge cases of the event, queue and time rules, included in the testbench module

// first cycle from irq_watch_from on in which irq is high, -1 while none
longint irq_watch_from = -1;
longint irq_rise = -1;

always @(negedge clk)
  if (irq_watch_from >= 0 && irq_rise < 0 && !in_reset && cyc >= irq_watch_from && irq === 1'b1)
    irq_rise = cyc;

task automatic watch_irq(input longint from);
  irq_rise       = -1;
  irq_watch_from = from;
endtask

// a read whose setup cycle is exactly the given one
task automatic read_at(input longint setup, input logic [11:0] addr, output logic [31:0] value);
  require(cyc < setup, $sformatf("read of %s planned for cycle %0d, already at %0d",
                                 reg_name(addr), setup, cyc));
  wait_until_cycle(setup - 1);
  apb_read(addr, value);
  require(apb_setup_cycle == setup, $sformatf("read of %s set up in %0d, planned %0d",
                                              reg_name(addr), apb_setup_cycle, setup));
endtask

task automatic count_of(input int code, output longint value);
  logic [31:0] word;
  apb_read(REG_COUNT0 + 12'(4 * code), word);
  value = longint'(word);
endtask

// the vectors of a packet, one per cycle, the first transferred at the given edge
task automatic send_packet_data(input bb_packet p, input longint first_transfer);
  for (int unsigned sym = 0; sym < p.n_sym; sym++)
    for (int unsigned sc = 0; sc < p.n_sc; sc++)
      send_vector(p, sym, sc, 1'b0, sc == p.n_sc - 1,
                  (sym == 0 && sc == 0) ? first_transfer : -1);
endtask

// One descriptor A of deadline D leaves the queue at edge D + offset. The
// channel of a later packet B skips A first. A then leaves when its data is
// finished: by its own one-vector packet joined at that edge, or, with
// by_skip, by the opening vector of B, which the data side takes past A.
// STATUS is read in cycle D + status_read, irq is enabled for DEADLINE_MISS
// alone and watched from cycle D - 2.
task automatic deadline_edge_case(input int offset, input bit by_skip, input int status_read);
  bb_packet a;
  bb_packet b;
  bb_seen_t seen;
  logic [31:0] status;
  logic [31:0] last_event;
  longint deadline;
  longint join_edge;
  longint misses;
  longint skips;
  longint base_misses;
  longint base_skips;
  longint t;
  bit miss;
  int k;
  string what;
  what = $sformatf("%s at D%s%0d, STATUS read in D + %0d", by_skip ? "skip by B's opening vector" :
                   "A's own vector", offset < 0 ? " - " : " + ", offset < 0 ? -offset : offset,
                   status_read);

  join_quiet();
  apb_write(REG_IRQ_ENABLE, 32'h0);
  a = new_packet(1, 1, 1, '{0, 0, 0, 0});
  b = new_packet(4, 1, 1, '{1, 0, 0, 0});
  deadline = cyc + 500;
  a.desc.deadline = 64'(deadline);
  push_packet(a);
  push_packet(b);
  k = chan_tlast_cycles.size();
  queue_chan(b, full_rate());
  wait_chan_last(k, t);
  require(qr_ready_cycle(b, t) < deadline - 20, $sformatf(
          "%s: B's channel READY by %0d, after the deadline %0d", what, qr_ready_cycle(b, t),
          deadline));

  // the channel side's skip of A has taken effect; start from a clear STATUS
  wait_cycles(8);
  apb_write(REG_STATUS, 32'h7FF);
  apb_write(REG_IRQ_ENABLE, 32'(1 << BB_EV_DEADLINE_MISS));
  count_of(BB_EV_DEADLINE_MISS, base_misses);
  count_of(BB_EV_PACKET_SKIPPED, base_skips);
  apb_check(REG_QUEUE_STATUS, 32'd2, {what, ": QUEUE_STATUS before the deadline"});
  watch_irq(deadline - 2);

  join_edge = deadline + offset;
  if (by_skip)
    for (int unsigned sc = 0; sc < 4; sc++)
      send_vector(b, 0, sc, 1'b0, sc == 3, (sc == 0) ? join_edge - 1 : -1);
  else send_vector(a, 0, 0, 1'b0, 1'b1, join_edge - 1);

  read_at(deadline + status_read, REG_STATUS, status);
  wait_until_cycle(deadline + 19);
  count_of(BB_EV_DEADLINE_MISS, misses);
  count_of(BB_EV_PACKET_SKIPPED, skips);
  apb_read(REG_LAST_EVENT, last_event);
  wait_until_cycle(deadline + 40);
  $display("deadline edge, %s: STATUS %h, DEADLINE_MISS +%0d, irq from %0d, LAST_EVENT %h", what,
           status, misses - base_misses, irq_rise < 0 ? -1 : irq_rise - deadline, last_event);

  // A is in the queue in cycle D only when it leaves at D or later, and it
  // raises no miss when it leaves at the edge that ends cycle D
  miss = (offset > 0);
  require(misses - base_misses == longint'(miss), $sformatf(
          "%s: DEADLINE_MISS counted %0d times, expected %0d", what, misses - base_misses, miss));
  require(skips - base_skips == longint'(by_skip), $sformatf(
          "%s: PACKET_SKIPPED counted %0d times, expected %0d", what, skips - base_skips, by_skip));

  if (!by_skip) begin
    // A's NOT_READY takes effect at D + 1, the miss at D + 2
    require(status[BB_EV_DEADLINE_MISS] == (miss && status_read >= 3), $sformatf(
            "%s: STATUS %h, DEADLINE_MISS bit expected %0b", what, status, miss && status_read >= 3));
    require(irq_rise == (miss ? deadline + 4 : -1), $sformatf(
            "%s: irq high from cycle %0d, expected %0d (D = %0d)", what, irq_rise,
            miss ? deadline + 4 : -1, deadline));
    require(last_event == {16'h0, 8'(a.id()), 8'(miss ? BB_EV_DEADLINE_MISS : BB_EV_NOT_READY)},
            $sformatf("%s: LAST_EVENT %h", what, last_event));
  end else if (!miss) begin
    // the skip takes effect at the edge after the join, D or D + 1
    require(status[BB_EV_DEADLINE_MISS] == 1'b0 && status[BB_EV_PACKET_SKIPPED] ==
            (join_edge + 1 < deadline + status_read), $sformatf(
            "%s: STATUS %h", what, status));
    require(irq_rise == -1, $sformatf("%s: irq high from cycle D + %0d", what,
                                      irq_rise - deadline));
    require(last_event == {16'h0, 8'(a.id()), 8'(BB_EV_PACKET_SKIPPED)}, $sformatf(
            "%s: LAST_EVENT %h", what, last_event));
  end else begin
    // A's miss, raised at D, and its skip, raised at D + 1, both take effect
    // at D + 2, one turn of each code, so LAST_EVENT takes DEADLINE_MISS
    require(irq_rise == deadline + 4, $sformatf(
            "%s: irq high from cycle %0d, expected D + 4", what, irq_rise - deadline));
    require(status[BB_EV_DEADLINE_MISS] == (status_read >= 3) &&
            status[BB_EV_PACKET_SKIPPED] == (status_read >= 3), $sformatf(
            "%s: STATUS %h, both bits expected %0b", what, status, status_read >= 3));
    require(last_event == {16'h0, 8'(a.id()), 8'(BB_EV_DEADLINE_MISS)}, $sformatf(
            "%s: LAST_EVENT %h with both at one edge", what, last_event));
  end

  // B's data, if not sent yet, and both descriptors gone
  if (!by_skip) send_packet_data(b, -1);
  drain();
  seen = by_skip ? sb.seen_of(b.id(), 0, 0) : sb.seen_of(a.id(), 0, 0);
  require(seen.transfer == join_edge - 1 && seen.stamp == join_edge - 1, $sformatf(
          "%s: first vector taken at %0d with input cycle %0d, planned join at %0d", what,
          seen.transfer, seen.stamp, join_edge));
  require(sb.not_ready_of(a.id()) == longint'(!by_skip) && sb.ready_of(b.id()) == 4, $sformatf(
          "%s: %0d of A not ready, %0d of B ready", what, sb.not_ready_of(a.id()),
          sb.ready_of(b.id())));
  apb_check(REG_QUEUE_STATUS, 32'd0, {what, ": QUEUE_STATUS after the packets"});
  count_of(BB_EV_DEADLINE_MISS, misses);
  require(misses - base_misses == longint'(miss), $sformatf(
          "%s: DEADLINE_MISS counted %0d times by the end", what, misses - base_misses));
  apb_write(REG_IRQ_ENABLE, 32'h0);
endtask

// 22. a descriptor finished by its own first vector at its deadline edge,
// one cycle before and one after
task automatic test_deadline_edge();
  for (int offset = -1; offset <= 1; offset++)
    for (int status_read = 2; status_read <= 3; status_read++)
      deadline_edge_case(offset, 1'b0, status_read);
endtask

// 23. the same, the descriptor skipped by the next packet's first vector
task automatic test_deadline_edge_skip();
  for (int offset = -1; offset <= 1; offset++)
    for (int status_read = 2; status_read <= 3; status_read++)
      deadline_edge_case(offset, 1'b1, status_read);
endtask

// a fresh block between the runs of a test, so no queue entry is left over
task automatic restart();
  join_quiet();
  drain();
  do_reset(2);
  wait_cycles(4);
endtask

// Three descriptors of one deadline D, no channel and no data. Their misses
// are raised at D and take effect one at every edge, D + 2, D + 3 and D + 4,
// the head of the queue first. One register is read in cycle D + read_cycle.
task automatic miss_order_run(input logic [11:0] addr, input int read_cycle);
  bb_packet q[3];
  logic [31:0] value;
  logic [31:0] expected;
  longint deadline;
  int shown;
  restart();
  deadline = cyc + 250;
  foreach (q[n]) begin
    q[n] = new_packet(4, 1, 1, '{0, 0, 0, 0});
    q[n].desc.deadline = 64'(deadline);
    push_packet(q[n]);
  end
  apb_write(REG_IRQ_ENABLE, 32'(1 << BB_EV_DEADLINE_MISS));
  watch_irq(deadline);
  read_at(deadline + read_cycle, addr, value);
  shown = read_cycle - 2;
  if (shown < 0) shown = 0;
  if (shown > 3) shown = 3;
  if (addr == REG_LAST_EVENT)
    expected = {16'h0, 8'(q[shown-1].id()), 8'(BB_EV_DEADLINE_MISS)};
  else expected = 32'(shown);
  $display("three misses at D: %s %h in a read set up in D + %0d", reg_name(addr), value,
           read_cycle);
  require(value === expected, $sformatf("three misses at D: %s %h in D + %0d, expected %h",
                                        reg_name(addr), value, read_cycle, expected));
  wait_until_cycle(deadline + 200);
  require(irq_rise == deadline + 4, $sformatf("three misses at D: irq from D + %0d, expected D + 4",
                                               irq_rise - deadline));
  expect_count(BB_EV_DEADLINE_MISS, 3);
  apb_check(REG_LAST_EVENT, {16'h0, 8'(q[2].id()), 8'(BB_EV_DEADLINE_MISS)},
            "three misses at D: LAST_EVENT at the end");
endtask

// An opening vector joined at J skips the two descriptors ahead of it. The
// skips take effect at J + 1 and J + 2, the head first.
task automatic skip_order_run(input logic [11:0] addr, input int read_cycle);
  bb_packet q[3];
  logic [31:0] value;
  logic [31:0] expected;
  longint join_edge;
  int shown;
  restart();
  foreach (q[n]) begin
    q[n] = new_packet(1, 1, 1, '{0, 0, 0, 0});
    push_packet(q[n]);
  end
  join_edge = cyc + 30;
  send_vector(q[2], 0, 0, 1'b0, 1'b1, join_edge - 1);
  read_at(join_edge + read_cycle, addr, value);
  shown = read_cycle - 1;
  if (shown < 0) shown = 0;
  if (shown > 2) shown = 2;
  if (addr == REG_LAST_EVENT)
    expected = (shown == 0) ? {16'h0, 8'(q[2].id()), 8'(BB_EV_NOT_READY)} :
                              {16'h0, 8'(q[shown-1].id()), 8'(BB_EV_PACKET_SKIPPED)};
  else expected = 32'(shown);
  $display("two skips at J: %s %h in a read set up in J + %0d", reg_name(addr), value, read_cycle);
  require(vector_join_cycle == join_edge, $sformatf(
          "two skips at J: vector joined at %0d, planned %0d", vector_join_cycle, join_edge));
  require(value === expected, $sformatf("two skips at J: %s %h in J + %0d, expected %h",
                                        reg_name(addr), value, read_cycle, expected));
  wait_cycles(20);
  expect_count(BB_EV_PACKET_SKIPPED, 2);
endtask

// 24. misses and skips pending together take effect one an edge, head first
task automatic test_event_order();
  for (int r = 2; r <= 5; r++) miss_order_run(REG_COUNT0 + 12'(4 * BB_EV_DEADLINE_MISS), r);
  for (int r = 3; r <= 5; r++) miss_order_run(REG_LAST_EVENT, r);
  for (int r = 1; r <= 3; r++) skip_order_run(REG_COUNT0 + 12'(4 * BB_EV_PACKET_SKIPPED), r);
  for (int r = 1; r <= 3; r++) skip_order_run(REG_LAST_EVENT, r);
  restart();
endtask

// A descriptor A whose channel was skipped by the channel of B leaves the
// queue when the last of its two vectors is joined at J, or with by_skip
// when the opening vector of B skips it at J. B sends one of its two
// symbols, so it stays. QUEUE_STATUS is read in J + read_cycle, or, with
// fill, two more descriptors fill the queue and a push of a fifth has its
// access cycle at J + read_cycle. Fullness is taken before the cycle, but A
// is stale once it can no longer be detected and its data is not open, and
// a push into the full queue then evicts it. With its own data open until
// J, the push at J - 1 finds nothing stale and is refused. At J A is stale
// with the edge's finish applied, so the push there evicts it although it
// leaves anyway. With by_skip A is stale from the channel skip on.
task automatic queue_leave_run(input bit fill, input bit by_skip, input int read_cycle);
  bb_packet a;
  bb_packet b;
  bb_packet extra[2];
  bb_packet late;
  bb_seen_t seen;
  logic [31:0] value;
  longint join_edge;
  longint t;
  longint overflows;
  int k;
  int n;
  bit refused;
  string what;
  what = $sformatf("%s in J + %0d, A finished by %s", fill ? "push to the full queue" :
                   "QUEUE_STATUS", read_cycle, by_skip ? "B's opening vector" : "its own vector");
  restart();
  a = new_packet(2, 1, 1, '{0, 0, 0, 0});
  b = new_packet(4, 2, 1, '{1, 0, 0, 0});
  push_packet(a);
  push_packet(b);
  if (fill) foreach (extra[m]) begin
    extra[m] = new_packet(4, 1, 1, '{1, 0, 0, 0});
    push_packet(extra[m]);
  end
  k = chan_tlast_cycles.size();
  queue_chan(b, full_rate());
  wait_chan_last(k, t);
  wait_cycles(8);
  apb_check(REG_QUEUE_STATUS, fill ? 32'd4 : 32'd2, {what, ": QUEUE_STATUS before the join"});
  join_edge = cyc + 60;
  if (by_skip)
    for (int unsigned sc = 0; sc < 4; sc++)
      send_vector(b, 0, sc, 1'b0, sc == 3, (sc == 0) ? join_edge - 1 : -1);
  else begin
    send_vector(a, 0, 0, 1'b0, 1'b0, join_edge - 30);
    send_vector(a, 0, 1, 1'b0, 1'b1, join_edge - 1);
  end

  if (!fill) begin
    read_at(join_edge + read_cycle, REG_QUEUE_STATUS, value);
    $display("%s: QUEUE_STATUS %0d", what, value);
    require(value == ((read_cycle <= 0) ? 2 : 1), $sformatf(
            "%s: QUEUE_STATUS %0d, expected %0d", what, value, (read_cycle <= 0) ? 2 : 1));
  end else begin
    late = new_packet(4, 1, 1, '{1, 0, 0, 0});
    apb_write(REG_DESC_ID, 32'(late.desc.pkt_id));
    apb_write(REG_DESC_NSC, 32'(late.desc.n_sc));
    apb_write(REG_DESC_NSYM, 32'(late.desc.n_sym));
    apb_write(REG_DESC_STREAMS, streams_word(late.desc));
    apb_write(REG_DESC_G, g_word(late.desc));
    apb_write(REG_DESC_DL_LO, late.desc.deadline[31:0]);
    apb_write(REG_DESC_DL_HI, late.desc.deadline[63:32]);
    count_of(BB_EV_QUEUE_OVERFLOW, overflows);
    n = push_results.size();
    wait_until_cycle(join_edge + read_cycle - 2);
    apb_write(REG_DESC_PUSH, 32'h1);
    require(apb_setup_cycle + 1 == join_edge + read_cycle, $sformatf(
            "%s: push access cycle %0d, planned %0d", what, apb_setup_cycle + 1,
            join_edge + read_cycle));
    // A descriptor that leaves at the push's own edge is not evicted. Before
    // that edge A is stale only once its channel is skipped and its data is
    // not open, which is the case when B's opening vector finishes it.
    refused = (read_cycle == 0) || (!by_skip && read_cycle < 0);
    wait_cycles(4);
    apb_read(REG_QUEUE_STATUS, value);
    count_of(BB_EV_QUEUE_OVERFLOW, t);
    $display("%s: QUEUE_STATUS %0d, QUEUE_OVERFLOW +%0d, model %s", what, value, t - overflows,
             (push_results.size() > n && push_results[n] != 0) ? "took it" : "refused it");
    require(value == (refused ? 3 : 4) && t - overflows == longint'(refused), $sformatf(
            "%s: QUEUE_STATUS %0d and QUEUE_OVERFLOW +%0d, expected %0d and +%0d", what, value,
            t - overflows, refused ? 3 : 4, refused));
    require(push_results.size() == n + 1 && push_results[n] == int'(!refused), $sformatf(
            "%s: the model %s the push", what, (push_results.size() > n && push_results[n] != 0) ?
            "took" : "refused"));
  end
  drain();
  check_events();
  seen = by_skip ? sb.seen_of(b.id(), 0, 0) : sb.seen_of(a.id(), 0, 1);
  require(seen.transfer == join_edge - 1 && seen.stamp == join_edge - 1, $sformatf(
          "%s: the vector that finishes A taken at %0d, input cycle %0d, planned join at %0d",
          what, seen.transfer, seen.stamp, join_edge));
endtask

// 25. the edge at which a finished descriptor leaves the queue, and a push
// that meets it, with the descriptor finished by its own vector or skipped
task automatic queue_leave_runs(input bit by_skip);
  for (int r = 0; r <= 2; r++) queue_leave_run(1'b0, by_skip, r);
  for (int r = -1; r <= 1; r++) queue_leave_run(1'b1, by_skip, r);
endtask

// irq enabled for one code alone, from a clear STATUS, watched from now
task automatic irq_for(input int code);
  apb_write(REG_IRQ_ENABLE, 32'h0);
  apb_write(REG_STATUS, 32'h7FF);
  apb_write(REG_IRQ_ENABLE, 32'(1 << code));
  wait_cycles(2);
  require(irq === 1'b0, $sformatf("irq high with only %s enabled and STATUS clear",
                                  event_names[code]));
  watch_irq(cyc);
endtask

// An event taking effect at edge e raises irq from cycle e + 2
task automatic expect_irq_edge(input string what, input int code, input longint effect_edge);
  wait_until_cycle(effect_edge + 10);
  $display("figures: %s: irq from %0d, effect planned at edge %0d", what, irq_rise, effect_edge);
  require(irq_rise == effect_edge + 2, $sformatf(
          "%s: irq high from cycle %0d, expected %0d for the effect at edge %0d", what, irq_rise,
          effect_edge + 2, effect_edge));
  apb_write(REG_IRQ_ENABLE, 32'h0);
endtask

// 26. the edge of the events that top_event_timing leaves out, by irq
task automatic test_event_edges();
  bb_packet p;
  bb_packet q[4];
  bb_desc_t bad;
  bb_seen_t seen;
  bit accepted;
  longint edge_at;
  longint first;
  longint dropped;
  longint t;
  int k;

  // DESC_INVALID and QUEUE_OVERFLOW at the edge that ends the push's access cycle
  p = new_packet(4, 1, 1, '{0, 0, 0, 0});
  bad = p.desc;
  bad.n_sym = 0;
  irq_for(BB_EV_DESC_INVALID);
  push_desc(bad, accepted);
  expect_irq_edge("DESC_INVALID", BB_EV_DESC_INVALID, apb_setup_cycle + 1);
  foreach (q[n]) begin
    q[n] = new_packet(1, 1, 1, '{0, 0, 0, 0});
    push_packet(q[n]);
  end
  irq_for(BB_EV_QUEUE_OVERFLOW);
  push_desc(p.desc, accepted);
  require(!accepted, "model took a push to a full queue");
  expect_irq_edge("QUEUE_OVERFLOW", BB_EV_QUEUE_OVERFLOW, apb_setup_cycle + 1);
  restart();

  // INDEX_ERROR at the join of the vector past N_sc, in a packet whose
  // channel is READY
  p = new_packet(2, 1, 1, '{0, 0, 0, 0});
  push_packet(p);
  k = chan_tlast_cycles.size();
  queue_chan(p, full_rate());
  wait_chan_last(k, t);
  wait_until_cycle(qr_ready_cycle(p, t));
  irq_for(BB_EV_INDEX_ERROR);
  edge_at = cyc + 40;
  send_vector(p, 0, 0, 1'b0, 1'b0, edge_at - 2);
  send_vector(p, 0, 5, 1'b0, 1'b0);
  send_vector(p, 0, 1, 1'b0, 1'b1);
  expect_irq_edge("INDEX_ERROR", BB_EV_INDEX_ERROR, edge_at);
  restart();
  seen = sb.seen_of(p.id(), 0, 5);
  require(seen.transfer == edge_at - 1 && seen.stamp == edge_at - 1 && seen.flags.index_err,
          $sformatf("INDEX_ERROR: vector taken at %0d, stamp %0d, flags %b, planned join %0d",
                    seen.transfer, seen.stamp, seen.flags, edge_at));
  require(sb.ready_of(p.id()) == 2, "INDEX_ERROR: the packet's two vectors are not ready");

  // APRIORI_ERROR of a flagged vector that meets a newer beat, at its join
  p = new_packet(2, 2, 1, '{1, 0, 0, 0});
  push_packet(p);
  send_prior(p, 1, 1);
  send_vector(p, 0, 0, 1'b0, 1'b0);
  send_vector(p, 0, 1, 1'b0, 1'b1);
  join_quiet();
  irq_for(BB_EV_APRIORI_ERROR);
  edge_at = cyc + 30;
  send_vector(p, 1, 0, 1'b1, 1'b0, edge_at - 1);
  send_vector(p, 1, 1, 1'b1, 1'b1);
  expect_irq_edge("APRIORI_ERROR of a vector alone", BB_EV_APRIORI_ERROR, edge_at);
  restart();
  seen = sb.seen_of(p.id(), 1, 0);
  require(seen.stamp == edge_at - 1 && seen.flags.apriori_err && !seen.flags.apriori_used,
          $sformatf("APRIORI_ERROR: vector stamp %0d, flags %b, planned join %0d", seen.stamp,
                    seen.flags, edge_at));
  seen = sb.seen_of(p.id(), 1, 1);
  require(seen.flags.apriori_used, "APRIORI_ERROR: the held beat was not used by its vector");

  // APRIORI_ERROR of an older beat dropped alone while a flagged vector waits
  p = new_packet(2, 2, 1, '{1, 0, 0, 0});
  push_packet(p);
  apb_write(REG_PRIOR_WAIT, 32'd500);
  send_vector(p, 0, 0, 1'b0, 1'b0);
  send_vector(p, 0, 1, 1'b0, 1'b1);
  send_vector(p, 1, 0, 1'b1, 1'b0);
  send_vector(p, 1, 1, 1'b1, 1'b1);
  wait_cycles(40);
  irq_for(BB_EV_APRIORI_ERROR);
  edge_at = cyc + 30;
  send_prior(p, 0, 1, edge_at - 1);
  send_prior(p, 1, 0, edge_at + 20);
  send_prior(p, 1, 1);
  expect_irq_edge("APRIORI_ERROR of an older beat", BB_EV_APRIORI_ERROR, edge_at);
  restart();
  seen = sb.seen_of(p.id(), 1, 0);
  require(seen.flags.apriori_used && !seen.flags.apriori_err, $sformatf(
          "older beat: the waiting vector's flags %b", seen.flags));
  apb_write(REG_PRIOR_WAIT, PRIOR_WAIT_RESET);

  // OVERRUN of the 65th vector of a stall, at its input cycle + L + 1
  p = new_packet(100, 1, 1, '{0, 0, 0, 0});
  push_packet(p);
  irq_for(BB_EV_OVERRUN);
  first = cyc + 30;
  add_stall(first + LATENCY - 10, 300);
  send_packet_data(p, first);
  dropped = sb.dropped;
  expect_irq_edge("OVERRUN", BB_EV_OVERRUN, first + 64 + LATENCY + 1);
  restart();
  require(sb.dropped - dropped == 36, $sformatf("OVERRUN: %0d vectors dropped, expected 36",
                                                sb.dropped - dropped));
endtask

// flags a vector must show, from its TUSER symbol and subcarrier
task automatic expect_prior_flags(input bb_packet p, input int unsigned sym, input int unsigned sc,
                                  input bit used);
  bb_seen_t seen;
  seen = sb.seen_of(p.id(), sym, sc);
  require(seen.stamp >= 0 && seen.flags.apriori_used == used && seen.flags.apriori_err == !used,
          $sformatf("vector of symbol %0d subcarrier %0d: flags %b, a-priori %s expected", sym, sc,
                    seen.flags, used ? "used" : "error"));
endtask

// 27. the a-priori order compares symbols modulo 4096 as signed 12-bit numbers
task automatic test_prior_wrap();
  bb_packet p;
  longint t;
  int k;
  int unsigned beats[$];
  p = new_packet(4, 4, 1, '{1, 0, 0, 0});
  push_packet(p);
  k = chan_tlast_cycles.size();
  queue_chan(p, full_rate());
  wait_chan_last(k, t);

  // The symbols after the opening one carry 4095, 0 and 2047 in TUSER,
  // which is not checked there. Beats as (symbol, subcarrier), in order:
  //   (4095,2) for vector (4095,1): newer, the vector goes alone
  //   (0,0)    for vector (4095,3): newer across the wrap
  //   (4094,3) for vector (0,1):    older across the wrap, dropped
  //   (2048,2) for vector (0,2):    2048 behind, older, dropped
  //   (2047,0) for vector (0,3):    2047 ahead, newer
  beats = '{4095, 0, 4095, 2, 0, 0, 4094, 3, 0, 1, 2048, 2, 0, 2, 2047, 0};
  for (int n = 0; n < beats.size(); n += 2) send_prior(p, beats[n], beats[n+1]);
  for (int unsigned sc = 0; sc < 4; sc++)
    send_vector(p, 0, sc, 1'b0, sc == 3, (sc == 0) ? qr_ready_cycle(p, t) : -1);
  for (int unsigned sc = 0; sc < 4; sc++) send_vector(p, 4095, sc, 1'b1, sc == 3);
  for (int unsigned sc = 0; sc < 4; sc++) send_vector(p, 0, sc, 1'b1, sc == 3);
  for (int unsigned sc = 0; sc < 4; sc++) send_vector(p, 2047, sc, sc == 0, sc == 3);
  drain();

  expect_prior_flags(p, 4095, 0, 1'b1);
  expect_prior_flags(p, 4095, 1, 1'b0);
  expect_prior_flags(p, 4095, 2, 1'b1);
  expect_prior_flags(p, 4095, 3, 1'b0);
  expect_prior_flags(p, 0, 0, 1'b1);
  expect_prior_flags(p, 0, 1, 1'b1);
  expect_prior_flags(p, 0, 2, 1'b1);
  expect_prior_flags(p, 0, 3, 1'b0);
  expect_prior_flags(p, 2047, 0, 1'b1);
  require(sb.ready_of(p.id()) == 16, "prior_wrap: the packet is not all ready");
  expect_count(BB_EV_APRIORI_ERROR, 5);
endtask

// A flagged vector transferred at t waits with no beat; PRIOR_WAIT is
// written with its access cycle at t + at. Returns the seen vector.
task automatic wait_written(input bb_packet p, input int unsigned sc, input int unsigned old_wait,
                            input int unsigned new_wait, input longint at, input longint beat_at,
                            output bb_seen_t seen, output longint transfer);
  apb_write(REG_PRIOR_WAIT, 32'(old_wait));
  join_quiet();
  transfer = cyc + 20;
  send_vector(p, 1, sc, 1'b1, sc == p.n_sc - 1, transfer);
  if (beat_at >= 0) send_prior(p, 1, sc, transfer + beat_at);
  wait_until_cycle(transfer + at - 2);
  apb_write(REG_PRIOR_WAIT, 32'(new_wait));
  require(apb_setup_cycle + 1 == transfer + at, $sformatf(
          "PRIOR_WAIT write in cycle %0d, planned %0d", apb_setup_cycle + 1, transfer + at));
  join_quiet();
  wait_cycles(LATENCY + 10);
  seen = sb.seen_of(p.id(), 1, sc);
endtask

// 28. PRIOR_WAIT written while a flagged vector waits: the running count
// meets the new value from the edge after the write
task automatic test_prior_wait_write();
  bb_packet p;
  bb_seen_t seen;
  longint t;
  longint transfer;
  int k;
  p = new_packet(4, 2, 1, '{2, 0, 0, 0});
  push_packet(p);
  k = chan_tlast_cycles.size();
  queue_chan(p, full_rate());
  wait_chan_last(k, t);
  for (int unsigned sc = 0; sc < 4; sc++)
    send_vector(p, 0, sc, 1'b0, sc == 3, (sc == 0) ? qr_ready_cycle(p, t) : -1);

  // lowered below the count: joined alone at the edge after the write
  wait_written(p, 0, 1000, 20, 100, -1, seen, transfer);
  $display("figures: W 1000 lowered to 20 in cycle t + 100: input cycle t + %0d", seen.stamp - transfer);
  require(seen.stamp == transfer + 100 && seen.flags.apriori_err, $sformatf(
          "lowered PRIOR_WAIT: input cycle t + %0d, flags %b, expected t + 100 and an error",
          seen.stamp - transfer, seen.flags));

  // lowered to the count of the edge after the write: one edge more
  wait_written(p, 1, 1000, 101, 100, -1, seen, transfer);
  $display("figures: W 1000 lowered to 101 in cycle t + 100: input cycle t + %0d", seen.stamp - transfer);
  require(seen.stamp == transfer + 101 && seen.flags.apriori_err, $sformatf(
          "PRIOR_WAIT lowered to the count: input cycle t + %0d, flags %b, expected t + 101",
          seen.stamp - transfer, seen.flags));

  // raised before the wait ran out: the late beat is still used
  wait_written(p, 2, 30, 500, 20, 150, seen, transfer);
  $display("figures: W 30 raised to 500 in cycle t + 20: input cycle t + %0d", seen.stamp - transfer);
  require(seen.stamp == transfer + 150 && seen.flags.apriori_used, $sformatf(
          "raised PRIOR_WAIT: input cycle t + %0d, flags %b, expected t + 150 with the beat used",
          seen.stamp - transfer, seen.flags));

  // raised in the cycle the old value runs out: too late
  wait_written(p, 3, 30, 500, 31, 150, seen, transfer);
  $display("figures: W 30 raised to 500 in cycle t + 31: input cycle t + %0d", seen.stamp - transfer);
  require(seen.stamp == transfer + 30 && seen.flags.apriori_err, $sformatf(
          "PRIOR_WAIT raised at the timeout: input cycle t + %0d, flags %b, expected t + 30",
          seen.stamp - transfer, seen.flags));
  drain();
  apb_write(REG_PRIOR_WAIT, PRIOR_WAIT_RESET);
  require(sb.ready_of(p.id()) == 8, "prior_wait_write: the packet is not all ready");
endtask

// 29. the time base across the carry into bit 32: TIME_HI as captured,
// timestamps and the deadline compare on all 64 bits
task automatic test_time_wide();
  localparam longint unsigned CARRY = 64'h0000_0002_0000_0000;
  bb_packet p;
  bb_packet passed;
  bb_packet ahead;
  logic [31:0] value;
  longint load_cycle;
  longint carry_cycle;
  longint miss_cycle;
  longint t;
  longint misses;
  int k;

  // a packet READY before the load, whose vectors straddle the carry
  p = new_packet(16, 1, 2, '{1, 2, 0, 0});
  push_packet(p);
  k = chan_tlast_cycles.size();
  queue_chan(p, full_rate());
  wait_chan_last(k, t);
  wait_until_cycle(qr_ready_cycle(p, t));

  apb_write(REG_TIME_LOAD_LO, 32'(CARRY - 600));
  apb_write(REG_TIME_LOAD_HI, 32'((CARRY - 600) >> 32));
  apb_write(REG_TIME_CMD, 32'h1);
  load_cycle  = apb_setup_cycle + 2;
  carry_cycle = load_cycle + 600;
  require(sb.stamp_of(carry_cycle) == longint'(CARRY), "time_wide: load not where planned");

  // deadline 0x0_FFFF_FFFF is behind in the upper half only: missed at once
  passed = new_packet(4, 1, 1, '{0, 0, 0, 0});
  passed.desc.deadline = 64'h0000_0000_FFFF_FFFF;
  push_packet(passed);
  wait_cycles(5);
  expect_count(BB_EV_DEADLINE_MISS, 1);

  // deadline 0x2_0000_0010 is ahead in the upper half only: missed 16 cycles after the carry
  apb_write(REG_STATUS, 32'h7FF);
  apb_write(REG_IRQ_ENABLE, 32'(1 << BB_EV_DEADLINE_MISS));
  watch_irq(cyc);
  ahead = new_packet(4, 1, 1, '{0, 0, 0, 0});
  ahead.desc.deadline = CARRY + 16;
  push_packet(ahead);
  miss_cycle = carry_cycle + 16;
  send_packet_data(p, carry_cycle - 8);

  // TIME_HI keeps the upper half of the last TIME_LO read across the carry
  read_at(carry_cycle - 1, REG_TIME_LO, value);
  require(value == 32'hFFFF_FFFF, $sformatf("TIME_LO %h the cycle before the carry", value));
  read_at(carry_cycle + 2, REG_TIME_HI, value);
  require(value == 32'h1, $sformatf("TIME_HI %h after the carry, captured before it", value));
  read_at(carry_cycle + 5, REG_TIME_LO, value);
  require(value == 32'h5, $sformatf("TIME_LO %h five cycles after the carry", value));
  read_at(carry_cycle + 8, REG_TIME_HI, value);
  require(value == 32'h2, $sformatf("TIME_HI %h captured after the carry", value));

  read_at(miss_cycle + 2, REG_COUNT0 + 12'(4 * BB_EV_DEADLINE_MISS), value);
  require(value == 1, $sformatf("DEADLINE_MISS %0d in D + 2 of a deadline past the carry", value));
  read_at(miss_cycle + 5, REG_COUNT0 + 12'(4 * BB_EV_DEADLINE_MISS), value);
  require(value == 2, $sformatf("DEADLINE_MISS %0d in D + 5 of a deadline past the carry", value));
  require(irq_rise == miss_cycle + 4, $sformatf(
          "irq from D + %0d for a deadline past the carry, expected D + 4", irq_rise - miss_cycle));
  apb_write(REG_IRQ_ENABLE, 32'h0);
  drain();
  require(sb.ready_of(p.id()) == 16, "time_wide: the packet across the carry is not all ready");
  count_of(BB_EV_DEADLINE_MISS, misses);
  require(misses == 2, $sformatf("time_wide: %0d deadline misses at the end, expected 2", misses));
endtask

// 30. beats held in the three input slices at a reset are gone after it
task automatic test_reset_held();
  bb_packet x;
  bb_beat beats[$];
  longint t;
  int k;
  x = new_packet(4, 2, 1, '{1, 0, 0, 0});

  // With the queue empty the channel start beat and the opening vector wait
  // in their slices, and the a-priori beats are held. Two beats each fill
  // the slices, so the sources present nothing more.
  x.chan_beats(beats, rng, full_rate());
  u_chan_src.push(beats[0]);
  u_chan_src.push(beats[1]);
  send_vector(x, 0, 0, 1'b0, 1'b0);
  send_vector(x, 0, 1, 1'b0, 1'b0);
  send_prior(x, 1, 0);
  send_prior(x, 1, 1);
  wait_cycles(30);
  require(chan_beats == 2 && u_rx_src.accepted == 2 && prior_beats == 2 && sources_idle(),
          $sformatf("reset_held: %0d channel beats, %0d vectors, %0d a-priori beats taken",
                    chan_beats, u_rx_src.accepted, prior_beats));
  require(chan_tready === 1'b0 && rx_tready === 1'b0 && prior_tready === 1'b0,
          "reset_held: a slice has room with two beats held");
  do_reset(2);

  // the whole packet again; the held vectors of symbol 1 find no beat of theirs
  push_packet(x);
  apb_write(REG_PRIOR_WAIT, 32'd40);
  k = chan_tlast_cycles.size();
  queue_chan(x, full_rate());
  wait_chan_last(k, t);
  send_prior(x, 1, 2);
  send_prior(x, 1, 3);
  for (int unsigned sc = 0; sc < 4; sc++)
    send_vector(x, 0, sc, 1'b0, sc == 3, (sc == 0) ? qr_ready_cycle(x, t) : -1);
  for (int unsigned sc = 0; sc < 4; sc++) send_vector(x, 1, sc, 1'b1, sc == 3);
  drain();
  expect_prior_flags(x, 1, 0, 1'b0);
  expect_prior_flags(x, 1, 1, 1'b0);
  expect_prior_flags(x, 1, 2, 1'b1);
  expect_prior_flags(x, 1, 3, 1'b1);
  require(sb.ready_of(x.id()) == 8, "reset_held: the packet after the reset is not all ready");
  for (int n = 0; n < BB_EVENTS; n++)
    expect_count(n, (n == BB_EV_APRIORI_ERROR) ? 2 : 0);
  apb_check(REG_QUEUE_STATUS, 32'd0, "reset_held: QUEUE_STATUS at the end");
  apb_write(REG_PRIOR_WAIT, PRIOR_WAIT_RESET);
endtask

// The descriptor's DESC_PUSH write has its access cycle, and so its push
// edge, at D + offset. It is in the queue from the cycle after, so its miss
// is raised at the end of that cycle or of cycle D, whichever is later, and
// takes effect two edges after.
task automatic deadline_push_case(input int offset);
  bb_packet p;
  longint deadline;
  longint raised;
  int n;
  restart();
  p = new_packet(4, 1, 1, '{0, 0, 0, 0});
  deadline = cyc + 300;
  p.desc.deadline = 64'(deadline);
  apb_write(REG_DESC_ID, 32'(p.desc.pkt_id));
  apb_write(REG_DESC_NSC, 32'(p.desc.n_sc));
  apb_write(REG_DESC_NSYM, 32'(p.desc.n_sym));
  apb_write(REG_DESC_STREAMS, streams_word(p.desc));
  apb_write(REG_DESC_G, g_word(p.desc));
  apb_write(REG_DESC_DL_LO, p.desc.deadline[31:0]);
  apb_write(REG_DESC_DL_HI, p.desc.deadline[63:32]);
  apb_write(REG_IRQ_ENABLE, 32'(1 << BB_EV_DEADLINE_MISS));
  watch_irq(cyc);
  n = push_results.size();
  wait_until_cycle(deadline + offset - 2);
  apb_write(REG_DESC_PUSH, 32'h1);
  require(apb_setup_cycle + 1 == deadline + offset && push_results.size() == n + 1 &&
          push_results[n] != 0, $sformatf("push at D + %0d: access cycle %0d, planned %0d",
                                          offset, apb_setup_cycle + 1 - deadline, offset));
  raised = (deadline + offset + 1 > deadline) ? deadline + offset + 1 : deadline;
  wait_until_cycle(deadline + 20);
  $display("figures: push edge at D%s%0d: irq from D + %0d", offset < 0 ? " - " : " + ",
           offset < 0 ? -offset : offset, irq_rise - deadline);
  require(irq_rise == raised + 4, $sformatf(
          "push edge at D + %0d: irq from D + %0d, expected D + %0d", offset, irq_rise - deadline,
          raised + 4 - deadline));
  expect_count(BB_EV_DEADLINE_MISS, 1);
endtask

// 31. a descriptor pushed around its own deadline
task automatic test_deadline_push();
  for (int offset = -2; offset <= 1; offset++) deadline_push_case(offset);
  restart();
endtask

// A stray vector dropped at J and a stray channel beat transferred at
// J - 1 + offset, both dropped for framing. Reads one register in cycle
// J + read_cycle.
task automatic framing_pair_run(input bb_packet vector_packet, input bb_packet chan_packet,
                                input int offset, input logic [11:0] addr, input int read_cycle,
                                output logic [31:0] value, output longint base);
  bb_beat beats[$];
  bb_beat b;
  longint join_edge;
  join_quiet();
  wait_cycles(10);
  count_of(BB_EV_FRAMING_DROP, base);
  join_edge = cyc + 20;
  chan_packet.chan_beats(beats, rng, full_rate());
  b          = beats[3];
  b.last     = 1'b1;
  b.at_cycle = join_edge - 1 + offset;
  u_chan_src.push(b);
  stray_vector(vector_packet, join_edge - 1);
  read_at(join_edge + read_cycle, addr, value);
  require(framing_drop_cycle == join_edge, $sformatf(
          "framing pair: vector dropped at %0d, planned %0d", framing_drop_cycle, join_edge));
  wait_cycles(10);
endtask

// 32. a vector and a channel beat dropped for framing at one edge: LAST_EVENT names the vector's packet
task automatic test_framing_same_edge();
  bb_packet vector_packet;
  bb_packet chan_packet;
  logic [31:0] at_join;
  logic [31:0] after_join;
  logic [31:0] last_event;
  longint base;
  longint base_after;
  int found;
  next_id = 8'h71;
  vector_packet = new_packet(4, 2, 1, '{0, 0, 0, 0});
  chan_packet = new_packet(4, 1, 1, '{0, 0, 0, 0});

  // The edge at which a channel beat leaves its slice is not fixed, so we
  // find the transfer offset that drops it at the vector's edge J: nothing
  // shows in J, both show in J + 1.
  found = 0;
  for (int offset = -2; offset <= 1; offset++) begin
    framing_pair_run(vector_packet, chan_packet, offset, REG_COUNT0 + 12'(4 * BB_EV_FRAMING_DROP),
                     0, at_join, base);
    framing_pair_run(vector_packet, chan_packet, offset, REG_COUNT0 + 12'(4 * BB_EV_FRAMING_DROP),
                     1, after_join, base_after);
    $display("framing pair, channel beat at J - 1 %s %0d: FRAMING_DROP +%0d in J, +%0d in J + 1",
             offset < 0 ? "-" : "+", offset < 0 ? -offset : offset, longint'(at_join) - base,
             longint'(after_join) - base_after);
    if (longint'(at_join) == base && longint'(after_join) == base_after + 2) begin
      found++;
      framing_pair_run(vector_packet, chan_packet, offset, REG_LAST_EVENT, 1, last_event, base);
      require(last_event == {16'h0, 8'(vector_packet.id()), 8'(BB_EV_FRAMING_DROP)}, $sformatf(
              "framing pair at one edge: LAST_EVENT %h, expected the vector's packet %h",
              last_event, vector_packet.id()));
    end
  end
  require(found == 1, $sformatf("framing pair: %0d channel beat offsets dropped it at J", found));
  expect_count(BB_EV_FRAMING_DROP, 2 * (8 + found));
endtask

// 33. the time base across its wrap to zero: timestamps, TIME_HI, and a
// deadline of all ones, which the time base reaches in the cycle before
task automatic test_time_wrap();
  bb_packet p;
  bb_packet late;
  logic [31:0] value;
  longint load_cycle;
  longint wrap_cycle;
  longint t;
  int k;

  p = new_packet(16, 1, 2, '{3, 0, 0, 0});
  push_packet(p);
  k = chan_tlast_cycles.size();
  queue_chan(p, full_rate());
  wait_chan_last(k, t);
  wait_until_cycle(qr_ready_cycle(p, t));

  // the READY packet keeps its deadline of all ones, the late one has no channel
  late = new_packet(4, 1, 1, '{0, 0, 0, 0});
  push_packet(late);
  apb_write(REG_TIME_LOAD_LO, 32'hFFFF_FDA8);
  apb_write(REG_TIME_LOAD_HI, 32'hFFFF_FFFF);
  apb_write(REG_TIME_CMD, 32'h1);
  load_cycle = apb_setup_cycle + 2;
  wrap_cycle = load_cycle + 600;
  require(sb.stamp_of(wrap_cycle) == 0, "time_wrap: load not where planned");
  apb_write(REG_STATUS, 32'h7FF);
  apb_write(REG_IRQ_ENABLE, 32'(1 << BB_EV_DEADLINE_MISS));
  watch_irq(cyc);
  send_packet_data(p, wrap_cycle - 8);

  read_at(wrap_cycle - 2, REG_TIME_LO, value);
  require(value == 32'hFFFF_FFFE, $sformatf("TIME_LO %h two cycles before the wrap", value));
  read_at(wrap_cycle + 1, REG_TIME_HI, value);
  require(value == 32'hFFFF_FFFF, $sformatf("TIME_HI %h after the wrap, captured before it", value));
  read_at(wrap_cycle + 4, REG_TIME_LO, value);
  require(value == 32'h4, $sformatf("TIME_LO %h four cycles after the wrap", value));
  read_at(wrap_cycle + 7, REG_TIME_HI, value);
  require(value == 32'h0, $sformatf("TIME_HI %h captured after the wrap", value));

  // the late descriptor's miss, raised at the end of the last cycle before the wrap
  wait_until_cycle(wrap_cycle + 400);
  require(irq_rise == wrap_cycle - 1 + 4, $sformatf(
          "deadline of all ones: irq from %0d cycles after the wrap, expected 3", irq_rise - wrap_cycle));
  expect_count(BB_EV_DEADLINE_MISS, 1);
  apb_write(REG_IRQ_ENABLE, 32'h0);
  drain();
  require(sb.ready_of(p.id()) == 16, "time_wrap: the packet across the wrap is not all ready");
  expect_count(BB_EV_DEADLINE_MISS, 1);
endtask

// 34. A vector beyond N_sc is checked for its bank as well. In a packet whose
// channel never came it carries both flags and raises both events, in a
// ready packet only the index error. The two packets without a channel are
// finished on the data side first, so the channel of the third skips both
// at one edge and both leave there with their skips still to take effect.
task automatic test_index_not_ready();
  bb_packet p;
  bb_packet r;
  bb_packet q;
  logic [31:0] value;
  longint t;
  int k;
  p = new_packet(2, 1, 1, '{0, 0, 0, 0});
  r = new_packet(1, 1, 1, '{0, 0, 0, 0});
  push_packet(p);
  push_packet(r);
  send_vector(p, 0, 0, 1'b0, 1'b0);
  send_vector(p, 0, 5, 1'b0, 1'b1);
  send_vector(r, 0, 0, 1'b0, 1'b1);
  drain();
  $display("index error without a channel: %0d not ready, %0d index errors",
           sb.not_ready_of(p.id()), sb.index_err_out);
  require(sb.not_ready_of(p.id()) == 2 && sb.index_err_out == 1, $sformatf(
          "index error without a channel: %0d not ready and %0d index errors, expected 2 and 1",
          sb.not_ready_of(p.id()), sb.index_err_out));
  expect_count(BB_EV_NOT_READY, 3);
  expect_count(BB_EV_INDEX_ERROR, 1);
  apb_check(REG_QUEUE_STATUS, 32'd2, "two finished packets without a channel");

  q = new_packet(2, 1, 1, '{0, 0, 0, 0});
  push_packet(q);
  k = chan_tlast_cycles.size();
  queue_chan(q, full_rate());
  wait_chan_last(k, t);
  apb_read(REG_QUEUE_STATUS, value);
  require(value == 1, $sformatf("QUEUE_STATUS %0d after the channel skipped two, expected 1",
                                value));
  wait_until_cycle(qr_ready_cycle(q, t));
  send_vector(q, 0, 0, 1'b0, 1'b0);
  send_vector(q, 0, 5, 1'b0, 1'b1);
  drain();
  require(sb.not_ready_of(q.id()) == 0 && sb.ready_of(q.id()) == 1 && sb.index_err_out == 2,
          $sformatf("index error with the channel ready: %0d not ready, %0d ready, %0d index errors",
                    sb.not_ready_of(q.id()), sb.ready_of(q.id()), sb.index_err_out));
  expect_count(BB_EV_NOT_READY, 3);
  expect_count(BB_EV_INDEX_ERROR, 2);
  expect_count(BB_EV_PACKET_SKIPPED, 2);
endtask

task automatic run_spec_test(input string name);
  case (name)
    "deadline_edge": fork test_deadline_edge(); join
    "deadline_edge_skip": fork test_deadline_edge_skip(); join
    "event_order": fork test_event_order(); join
    "queue_leave": fork queue_leave_runs(1'b0); join
    "queue_leave_skip": fork queue_leave_runs(1'b1); join
    "event_edges": fork test_event_edges(); join
    "prior_wrap": fork test_prior_wrap(); join
    "prior_wait_write": fork test_prior_wait_write(); join
    "time_wide": fork test_time_wide(); join
    "reset_held": fork test_reset_held(); join
    "deadline_push": fork test_deadline_push(); join
    "framing_same_edge": fork test_framing_same_edge(); join
    "time_wrap": fork test_time_wrap(); join
    "index_not_ready": fork test_index_not_ready(); join
    default: $fatal(1, "FAIL: unknown test %s", name);
  endcase
endtask
