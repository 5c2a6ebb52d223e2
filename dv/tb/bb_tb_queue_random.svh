// Stale descriptors and stray a-priori beats at random, included in the testbench module
/* verilator lint_off WIDTHEXPAND */  // counts mix int and longint on purpose
/* verilator lint_off BLKSEQ */  // the monitor keeps its own state at the falling edge

// The host keeps its own view of the queue and works in actions, each one
// run until the block is quiet. A deadline that fell inside an action would
// make the expected events depend on its timing, so every action first
// waits out the deadlines of the next DEADLINE_GUARD cycles, and no action
// may last longer.
localparam longint DEADLINE_GUARD = 1200;

typedef enum int {
  KIND_GOOD,
  KIND_NO_CHANNEL,
  KIND_NO_DATA,
  KIND_NEITHER,
  KIND_DATA_FIRST,
  KIND_MISSED,
  KIND_LATE_DEADLINE
} packet_kind_t;

string kind_names[7] = '{
    "good",
    "no channel",
    "no data",
    "neither",
    "data first",
    "missed, held back",
    "late deadline"
};

typedef enum int {
  CHANNEL_WAITING,
  CHANNEL_TAKEN,
  CHANNEL_SKIPPED,
  CHANNEL_DROPPED
} channel_state_t;

string channel_state_names[4] = '{"waiting", "taken", "skipped", "dropped"};

// the a-priori beat of one flagged vector
typedef enum int {
  BEAT_SENT,
  BEAT_MISSING,
  BEAT_LATE
} beat_fate_t;

typedef enum int {
  OUTCOME_TAKEN,
  OUTCOME_DROPPED,
  OUTCOME_FRAMED,
  OUTCOME_STUCK
} side_outcome_t;

// a descriptor as the host expects the queue to hold it
typedef struct {
  int unsigned    order;
  int unsigned    id;
  packet_kind_t   kind;
  channel_state_t channel;
  bit             data_done;
  bit             missed;  // DEADLINE_MISS before its channel started
  longint         deadline;  // -1 for none
  bit             deadline_seen;
  bit             miss_raised;
  bit             evicted;
  int unsigned    skips;
} queued_desc_t;

class queue_random_packet;
  packet_kind_t  kind;
  bb_packet      packet;
  longint        deadline_offset;  // from the push, -1 for none
  bit            flagged[];  // per symbol
  beat_fate_t    fate[];  // per vector, symbol by symbol
  bb_pace        channel_pace;
  bb_pace        data_pace;
  longint        channel_end;
  side_outcome_t data_outcome;
  bit            data_sent;
  bit            data_ready;
endclass

queued_desc_t       expected_queue[$];
queued_desc_t       departed_descs[$];
int                 expected_events[BB_EVENTS];
int unsigned        channel_position;
int unsigned        data_position;
int unsigned        next_order;
bit                 last_event_known;
logic        [31:0] last_event_value;
bb_beat             late_beats[$];  // of finished packets, sent with the next flagged vectors
int unsigned        vectors_taken[int];
queue_random_packet held_back;  // missed descriptor whose beats wait for a push to a full queue
longint             action_start;

// figures
int unsigned        pushes_evicting;
int unsigned        pushes_refused;
int unsigned        pushes_invalid;
int unsigned        late_beats_sent;
int unsigned        early_beats_sent;
int unsigned        held_back_sent;
longint             longest_action;
int unsigned        checkpoints;
int unsigned        outcome_counts[2][4];  // channel and data side, by side_outcome_t
packet_kind_t       kind_bag[$];
int unsigned        last_event_checks;

// data transfers by packet id
always @(negedge clk) begin
  if (!in_reset && rx_tvalid && rx_tready) begin
    int id;
    id = int'(rx_tuser[31:24]);
    if (!vectors_taken.exists(id)) vectors_taken[id] = 0;
    vectors_taken[id]++;
  end
end

function automatic logic [31:0] event_word(input int code, input int unsigned id);
  return {16'h0, 8'(id), 8'(code)};
endfunction

function automatic string queue_text();
  string text;
  text = "";
  foreach (expected_queue[k])
    text = {
      text,
      $sformatf(
          " %02h(%s, channel %s, data %s%s)",
          expected_queue[k].id,
          kind_names[expected_queue[k].kind],
          channel_state_names[expected_queue[k].channel],
          expected_queue[k].data_done ? "done" : "waiting",
          expected_queue[k].missed ? ", missed" : ""
      )
    };
  return (text == "") ? " empty" : text;
endfunction

// Expected queue

function automatic int find_ahead(input int unsigned id, input int unsigned position);
  foreach (expected_queue[k])
  if (expected_queue[k].order >= position && expected_queue[k].id == id) return k;
  return -1;
endfunction

function automatic bit any_ahead(input int unsigned position);
  foreach (expected_queue[k]) if (expected_queue[k].order >= position) return 1'b1;
  return 1'b0;
endfunction

function automatic int banks_held();
  int held;
  held = 0;
  foreach (expected_queue[k])
  if (expected_queue[k].channel == CHANNEL_TAKEN && !expected_queue[k].data_done) held++;
  return held;
endfunction

function automatic bit is_stale(input queued_desc_t d);
  if (d.channel == CHANNEL_TAKEN && !d.data_done) return 1'b0;
  return d.data_done || d.channel == CHANNEL_SKIPPED || d.channel == CHANNEL_DROPPED || d.missed;
endfunction

// descriptors that both sides are done with leave
function automatic void retire_done();
  int k;
  k = 0;
  while (k < expected_queue.size()) begin
    if (expected_queue[k].channel != CHANNEL_WAITING && expected_queue[k].data_done) begin
      departed_descs.push_back(expected_queue[k]);
      expected_queue.delete(k);
    end else begin
      k++;
    end
  end
endfunction

function automatic bit expect_push(input bb_desc_t d, input bit valid, input packet_kind_t kind);
  queued_desc_t entry;
  bit full;
  full = expected_queue.size() >= CFG.desc_depth;
  if (!valid) begin
    expected_events[BB_EV_DESC_INVALID]++;
    if (full) expected_events[BB_EV_QUEUE_OVERFLOW]++;
    last_event_known = 1'b1;
    last_event_value = event_word(full ? BB_EV_QUEUE_OVERFLOW : BB_EV_DESC_INVALID, d.pkt_id);
    return 1'b0;
  end

  // The oldest stale descriptor makes room. A reduced queue of two bank
  // holders evicts the earlier one once it is overdue, which the host cannot
  // time, and the rounds push only while at most one bank is held.
  if (full) begin
    int oldest;
    oldest = -1;
    foreach (expected_queue[k]) if (oldest < 0 && is_stale(expected_queue[k])) oldest = k;
    if (oldest < 0 && banks_held() == int'(expected_queue.size()))
      $fatal(1, "FAIL queue_random: push of %02h into a queue of two bank holders", d.pkt_id);
    if (oldest < 0) begin
      expected_events[BB_EV_QUEUE_OVERFLOW]++;
      last_event_known = 1'b1;
      last_event_value = event_word(BB_EV_QUEUE_OVERFLOW, d.pkt_id);
      return 1'b0;
    end
    expected_queue[oldest].evicted = 1'b1;
    expected_queue[oldest].skips++;
    expected_events[BB_EV_PACKET_SKIPPED]++;
    last_event_known = 1'b1;
    last_event_value = event_word(BB_EV_PACKET_SKIPPED, expected_queue[oldest].id);
    departed_descs.push_back(expected_queue[oldest]);
    expected_queue.delete(oldest);
  end

  entry.order         = next_order++;
  entry.id            = d.pkt_id;
  entry.kind          = kind;
  entry.channel       = CHANNEL_WAITING;
  entry.data_done     = 1'b0;
  entry.missed        = 1'b0;
  entry.deadline      = (d.deadline == '1) ? -1 : longint'(d.deadline);
  entry.deadline_seen = 1'b0;
  entry.miss_raised   = 1'b0;
  entry.evicted       = 1'b0;
  entry.skips         = 0;
  expected_queue.push_back(entry);
  return 1'b1;
endfunction

// A start beat of packet id. Skips take effect after a CHANNEL_DROP of the
// same edge, those of descriptors that leave first, so the last one is the
// youngest that stays, or else the youngest that leaves.
function automatic side_outcome_t expect_channel(input int unsigned id, input int unsigned beats);
  int at;
  int last_leaving;
  int last_staying;
  side_outcome_t outcome;
  if (!any_ahead(channel_position)) return OUTCOME_STUCK;
  at = find_ahead(id, channel_position);
  if (at < 0) begin
    expected_events[BB_EV_FRAMING_DROP] += beats;
    last_event_known = 1'b1;
    last_event_value = event_word(BB_EV_FRAMING_DROP, id);
    return OUTCOME_FRAMED;
  end
  // A start beat that finds both banks held waits, and takes the earlier
  // holder's bank only once that one is overdue, so it is not sent.
  if (!expected_queue[at].data_done && banks_held() >= 2) return OUTCOME_STUCK;

  last_leaving = -1;
  last_staying = -1;
  for (int k = 0; k < at; k++) begin
    if (expected_queue[k].order < channel_position) continue;
    expected_queue[k].channel = CHANNEL_SKIPPED;
    expected_queue[k].skips++;
    expected_events[BB_EV_PACKET_SKIPPED]++;
    if (expected_queue[k].data_done) last_leaving = expected_queue[k].id;
    else last_staying = expected_queue[k].id;
  end
  channel_position = expected_queue[at].order + 1;

  if (expected_queue[at].data_done) begin
    expected_queue[at].channel = CHANNEL_DROPPED;
    expected_events[BB_EV_CHANNEL_DROP]++;
    last_event_known = 1'b1;
    last_event_value = event_word(BB_EV_CHANNEL_DROP, id);
    outcome = OUTCOME_DROPPED;
  end else begin
    expected_queue[at].channel = CHANNEL_TAKEN;
    outcome = OUTCOME_TAKEN;
  end
  if (last_staying >= 0 || last_leaving >= 0) begin
    last_event_known = 1'b1;
    last_event_value = event_word(BB_EV_PACKET_SKIPPED,
                                  (last_staying >= 0) ? last_staying : last_leaving);
  end
  retire_done();
  return outcome;
endfunction

// The vectors of packet id, all sent. Ready means detected with the channel.
function automatic side_outcome_t expect_data(input int unsigned id, input int unsigned vectors,
                                              output bit ready);
  int at;
  ready = 1'b0;
  if (!any_ahead(data_position)) return OUTCOME_STUCK;
  at = find_ahead(id, data_position);
  if (at < 0) begin
    expected_events[BB_EV_FRAMING_DROP] += vectors;
    return OUTCOME_FRAMED;
  end
  for (int k = 0; k < at; k++) begin
    if (expected_queue[k].order < data_position) continue;
    expected_queue[k].data_done = 1'b1;
    expected_queue[k].skips++;
    expected_events[BB_EV_PACKET_SKIPPED]++;
  end
  data_position = expected_queue[at].order + 1;
  ready = expected_queue[at].channel == CHANNEL_TAKEN;
  if (!ready) expected_events[BB_EV_NOT_READY] += vectors;
  expected_queue[at].data_done = 1'b1;
  retire_done();
  return OUTCOME_TAKEN;
endfunction

// Deadlines

// Wait out every pending deadline up to horizon cycles ahead. A miss is
// raised for a queued descriptor whose bank is not READY, and makes it stale
// if its channel has not started.
task automatic settle_deadlines(input longint horizon);
  longint latest;
  longint last_deadline;
  int last_id;
  latest = -1;
  foreach (expected_queue[k])
  if (expected_queue[k].deadline >= 0 && !expected_queue[k].deadline_seen &&
      expected_queue[k].deadline <= cyc + horizon && expected_queue[k].deadline > latest)
    latest = expected_queue[k].deadline;
  if (latest < 0) return;
  wait_until_cycle(latest + 6);

  // misses take effect one per edge, by deadline and then in queue order
  last_deadline = -1;
  last_id       = -1;
  foreach (expected_queue[k]) begin
    if (expected_queue[k].deadline < 0 || expected_queue[k].deadline_seen ||
        expected_queue[k].deadline > latest)
      continue;
    expected_queue[k].deadline_seen = 1'b1;
    if (expected_queue[k].channel == CHANNEL_TAKEN)
      fail($sformatf("queue_random: descriptor %02h has its channel and a deadline pending",
                     expected_queue[k].id));
    expected_queue[k].miss_raised = 1'b1;
    expected_events[BB_EV_DEADLINE_MISS]++;
    if (expected_queue[k].channel == CHANNEL_WAITING) expected_queue[k].missed = 1'b1;
    if (expected_queue[k].deadline >= last_deadline) begin
      last_deadline = expected_queue[k].deadline;
      last_id       = expected_queue[k].id;
    end
  end
  last_event_known = 1'b1;
  last_event_value = event_word(BB_EV_DEADLINE_MISS, last_id);
  checkpoint($sformatf("deadline %0d", latest));
endtask

task automatic begin_action();
  settle_deadlines(DEADLINE_GUARD);
  action_start = cyc;
endtask

task automatic end_action(input string what);
  if (cyc - action_start > longest_action) longest_action = cyc - action_start;
  if (cyc - action_start >= DEADLINE_GUARD)
    fail($sformatf("queue_random: %s took %0d cycles, the deadline guard is %0d", what,
                   cyc - action_start, DEADLINE_GUARD));
  foreach (expected_queue[k])
  if (expected_queue[k].deadline >= 0 && !expected_queue[k].deadline_seen &&
      expected_queue[k].deadline <= cyc + 2)
    fail($sformatf("queue_random: the deadline of %02h passed during %s", expected_queue[k].id,
                   what));
endtask

// Checks at a quiet point. A count that differs is reported and then taken
// from the block, so that one fault is reported once.
task automatic checkpoint(input string where);
  logic [31:0] value;
  checkpoints++;
  apb_read(REG_QUEUE_STATUS, value);
  if (value != 32'(expected_queue.size()))
    fail($sformatf("queue_random, %s, cycle %0d: QUEUE_STATUS %0d, expected %0d:%s", where, cyc,
                   value, expected_queue.size(), queue_text()));
  for (int n = 0; n < BB_EVENTS; n++) begin
    apb_read(REG_COUNT0 + 12'(4 * n), value);
    if (value != 32'(expected_events[n])) begin
      fail($sformatf("queue_random, %s, cycle %0d: %s count %0d, expected %0d; queue:%s", where,
                     cyc, event_names[n], value, expected_events[n], queue_text()));
      expected_events[n] = int'(value);
      last_event_known   = 1'b0;
    end
  end
  if (last_event_known) begin
    apb_read(REG_LAST_EVENT, value);
    last_event_checks++;
    if (value != last_event_value) begin
      fail($sformatf("queue_random, %s, cycle %0d: LAST_EVENT %h, expected %h", where, cyc, value,
                     last_event_value));
      last_event_value = value;
    end
  end
endtask

// Host actions

task automatic wait_for_stale(output bit found);
  longint earliest;
  earliest = -1;
  foreach (expected_queue[k])
  if (expected_queue[k].deadline >= 0 && !expected_queue[k].deadline_seen &&
      (earliest < 0 || expected_queue[k].deadline < earliest))
    earliest = expected_queue[k].deadline;
  found = earliest >= 0;
  if (found) settle_deadlines(earliest - cyc);
endtask

// Push, and while the queue refuses, wait for a deadline to make a
// descriptor stale and push again. Now and then an invalid copy goes first.
task automatic host_push(input queue_random_packet q);
  bb_desc_t bad;
  bit accepted;
  bit expected;
  bit found;
  bit full;
  bit release_due;
  release_due = 1'b0;
  begin_action();
  if (rng.below(5) == 0) begin
    bad       = q.packet.desc;
    bad.n_sym = '0;
    expected  = expect_push(bad, 1'b0, q.kind);
    push_desc(bad, accepted);
    require(!accepted, "queue_random: the model took a descriptor with N_sym 0");
    pushes_invalid++;
    wait_cycles(3);
    checkpoint($sformatf("invalid push of %02h", q.packet.id()));
  end
  end_action("invalid push");

  forever begin
    begin_action();
    if (q.deadline_offset >= 0) q.packet.desc.deadline = 64'(cyc + q.deadline_offset);
    full     = expected_queue.size() >= CFG.desc_depth;
    expected = expect_push(q.packet.desc, 1'b1, q.kind);
    if (expected && full) pushes_evicting++;
    push_desc(q.packet.desc, accepted);
    if (accepted != expected)
      fail($sformatf("queue_random: push of %02h, the model %s it and the host view %s it",
                     q.packet.id(), accepted ? "takes" : "refuses",
                     expected ? "takes" : "refuses"));
    wait_cycles(3);
    checkpoint($sformatf("push of %02h (%s)", q.packet.id(), kind_names[q.kind]));
    end_action("push");
    $display("queue_random: cycle %0d push of %02h (%s) %s, queue:%s", cyc, q.packet.id(),
             kind_names[q.kind], expected ? "taken" : "refused", queue_text());
    if (full && held_back != null && held_back != q) release_due = 1'b1;
    if (expected) break;
    pushes_refused++;
    wait_for_stale(found);
    if (!found) $fatal(1, "FAIL queue_random: the queue is full and no deadline is pending");
  end

  if (held_back != null && (release_due || q.kind == KIND_GOOD)) release_held_back();
endtask

task automatic channel_action(input queue_random_packet q);
  side_outcome_t outcome;
  int k;
  begin_action();
  outcome = expect_channel(q.packet.id(), q.packet.chan_total());
  outcome_counts[0][outcome]++;
  if (outcome == OUTCOME_STUCK) begin
    $display("queue_random: channel of %02h not sent, its start beat would wait for good",
             q.packet.id());
    end_action("channel");
    return;
  end
  k = chan_tlast_cycles.size();
  queue_chan(q.packet, q.channel_pace);
  wait_chan_last(k, q.channel_end);
  wait_cycles(CFG.desc_depth + 6);
  checkpoint($sformatf("channel of %02h", q.packet.id()));
  end_action("channel");
endtask

// Vectors of one packet, or of two back to back. The a-priori beats go out
// once the first vector has passed the port: the late beats of earlier
// packets first, then each packet's own in order, so a flagged vector whose
// beat is missing meets the next beat of its packet or of the next packet.
task automatic data_action(input queue_random_packet group[$]);
  bb_beat own[$];
  bb_beat carried[$];
  int counts_before[BB_EVENTS];
  int first_id;
  bit flagged_joined;
  bit only_framed;
  int framed_id;
  bit changed;
  begin_action();
  foreach (counts_before[n]) counts_before[n] = expected_events[n];
  carried        = late_beats;
  late_beats.delete();
  first_id       = -1;
  flagged_joined = 1'b0;
  only_framed    = 1'b1;
  framed_id      = -1;

  foreach (group[g]) begin
    queue_random_packet q;
    bb_packet p;
    longint at;
    bit opened;
    bit ready;
    q              = group[g];
    p              = q.packet;
    q.data_outcome = expect_data(p.id(), p.n_sc * p.n_sym, ready);
    q.data_ready   = ready;
    outcome_counts[1][q.data_outcome]++;
    if (q.data_outcome == OUTCOME_STUCK) begin
      $display("queue_random: data of %02h not sent, its opening vector would wait for good",
               p.id());
      continue;
    end
    q.data_sent = 1'b1;
    opened      = q.data_outcome == OUTCOME_TAKEN;
    if (opened) only_framed = 1'b0;
    else framed_id = p.id();
    at = q.data_ready ? qr_ready_cycle(p, q.channel_end) : -1;
    for (int unsigned s = 0; s < p.n_sym; s++)
    queue_symbols(p, s, 1, q.data_pace, (s == 0) ? at : -1, opened && q.flagged[s]);
    if (first_id < 0) first_id = p.id();
    if (!opened) continue;

    for (int unsigned s = 0; s < p.n_sym; s++) begin
      if (!q.flagged[s]) continue;
      flagged_joined = 1'b1;
      for (int unsigned sc = 0; sc < p.n_sc; sc++) begin
        case (q.fate[s*p.n_sc+sc])
          BEAT_SENT: begin
            own.push_back(p.prior_beat(rng, s, s, sc));
            if (g > 0) early_beats_sent++;
          end
          BEAT_LATE: begin
            // a strong wrong beat, so that a join with it shows in the LLRs
            late_beats.push_back(p.prior_beat(rng, s, s, sc, 1'b1));
            expected_events[BB_EV_APRIORI_ERROR]++;
          end
          default: expected_events[BB_EV_APRIORI_ERROR]++;
        endcase
      end
    end
  end

  // every late beat is older than any flagged vector here, so the first one drops them
  if (flagged_joined) begin
    while (!vectors_taken.exists(first_id)) @(negedge clk);
    foreach (carried[k]) u_prior_src.push(carried[k]);
    expected_events[BB_EV_APRIORI_ERROR] += carried.size();
    late_beats_sent += carried.size();
    foreach (own[k]) u_prior_src.push(own[k]);
  end else begin
    foreach (carried[k]) late_beats.push_front(carried[carried.size()-1-k]);
  end

  drain();
  changed = 1'b0;
  foreach (counts_before[n]) if (counts_before[n] != expected_events[n]) changed = 1'b1;
  if (changed) begin
    last_event_known = only_framed && framed_id >= 0;
    last_event_value = event_word(BB_EV_FRAMING_DROP, framed_id);
  end
  checkpoint($sformatf("data of %02h%s", group[0].packet.id(),
                       (group.size() > 1) ? $sformatf(" and %02h", group[1].packet.id()) : ""));
  foreach (group[g]) check_vectors(group[g]);
  end_action("data");
endtask

// Every vector against the spec: its flags, readiness, and for a packet
// whose descriptor was gone, no output at all
task automatic check_vectors(input queue_random_packet q);
  bb_packet p;
  p = q.packet;
  if (!q.data_sent) return;
  if (q.data_outcome == OUTCOME_FRAMED) begin
    require(sb.ready_of(p.id()) + sb.not_ready_of(p.id()) == 0,
            $sformatf("queue_random: vectors of %02h, framed as never pushed, came out", p.id()));
    return;
  end
  for (int unsigned s = 0; s < p.n_sym; s++) begin
    for (int unsigned sc = 0; sc < p.n_sc; sc++) begin
      bb_seen_t seen;
      bit used;
      bit error;
      seen  = sb.seen_of(p.id(), s, sc);
      used  = q.flagged[s] && q.fate[s*p.n_sc+sc] == BEAT_SENT;
      error = q.flagged[s] && q.fate[s*p.n_sc+sc] != BEAT_SENT;
      if (seen.stamp < 0) begin
        fail($sformatf("queue_random: vector %02h symbol %0d subcarrier %0d never came out",
                       p.id(), s, sc));
        continue;
      end
      if (seen.flags.apriori_used !== used || seen.flags.apriori_err !== error ||
          seen.flags.not_ready !== !q.data_ready || seen.flags.index_err !== 1'b0)
        fail($sformatf(
             "queue_random: vector %02h symbol %0d subcarrier %0d flags %b, expected a-priori %s%s",
             p.id(),
             s,
             sc,
             seen.flags,
             used ? "used" : (error ? "error" : "none"),
             q.data_ready ? "" : ", not ready"
             ));
    end
  end
endtask

task automatic release_held_back();
  queue_random_packet q;
  queue_random_packet group[$];
  q         = held_back;
  held_back = null;
  held_back_sent++;
  channel_action(q);
  group.push_back(q);
  data_action(group);
endtask

// Packets

function automatic queue_random_packet new_case(input packet_kind_t kind, input int tail = 0,
                                                input bit all_sent = 1'b0,
                                                input bit far_deadline = 1'b0);
  queue_random_packet q;
  int unsigned mods[BB_STREAMS];
  int unsigned total;
  int flagged_vectors[$];
  q      = new;
  q.kind = kind;
  mods   = '{0, 0, 0, 0};
  if (rng.below(6) == 0) mods[0] = 1;
  q.packet = new_packet(rng.range(2, 8), rng.range(1, 3), rng.range(1, 2), mods, -1.0,
                        (rng.below(2) == 0) ? 4 : 8);
  q.packet.desc.qr_mmse = rng.below(2);
  q.channel_pace        = (rng.below(2) == 0) ? full_rate() : chan_pace();
  q.data_pace           = (rng.below(2) == 0) ? full_rate() : line_pace();

  case (kind)
    KIND_NEITHER:
    if (far_deadline) q.deadline_offset = DEADLINE_GUARD + rng.range(400, 1200);
    else if (rng.below(2) == 0) q.deadline_offset = DEADLINE_GUARD + rng.range(100, 800);
    else q.deadline_offset = rng.range(120, 400);
    KIND_NO_CHANNEL: q.deadline_offset = (rng.below(3) == 0) ? rng.range(120, 400) : -1;
    KIND_MISSED, KIND_LATE_DEADLINE: q.deadline_offset = rng.range(120, 400);
    default: q.deadline_offset = -1;
  endcase

  // flagged symbols and the fate of each beat; a held-back packet may be
  // framed as never pushed, so its vectors carry no flag
  total     = q.packet.n_sc * q.packet.n_sym;
  q.flagged = new[q.packet.n_sym];
  q.fate    = new[total];
  foreach (q.flagged[s]) q.flagged[s] = (kind != KIND_MISSED) && (all_sent || rng.below(2) == 0);
  if (tail > 0) q.flagged[q.packet.n_sym-1] = 1'b1;
  foreach (q.fate[k]) begin
    int unsigned pick;
    pick      = rng.below(10);
    q.fate[k] = BEAT_SENT;
    if (!all_sent && pick == 7) q.fate[k] = BEAT_MISSING;
    if (!all_sent && pick >= 8) q.fate[k] = BEAT_LATE;
    if (q.flagged[k/q.packet.n_sc]) flagged_vectors.push_back(k);
  end
  // the last flagged beats of the first of two packets are missing, so
  // that the second one's beats come early
  for (int n = 0; n < tail && n < flagged_vectors.size(); n++)
  q.fate[flagged_vectors[flagged_vectors.size()-1-n]] =
      (rng.below(2) == 0) ? BEAT_MISSING : BEAT_LATE;
  return q;
endfunction

// kinds that stay queued until a channel start skips them or a push evicts them
function automatic packet_kind_t pick_lingering_kind();
  forever begin
    case (rng.below(3))
      0: return KIND_NO_CHANNEL;
      1: if (held_back == null) return KIND_MISSED;
      default: return KIND_NEITHER;
    endcase
  end
endfunction

// Every kind in turn, in a shuffled order, so that a short run meets them all
function automatic packet_kind_t pick_kind();
  packet_kind_t kind;
  for (int tries = 0; tries < 12; tries++) begin
    if (kind_bag.size() == 0) begin
      kind_bag = '{KIND_NO_CHANNEL, KIND_NO_DATA, KIND_NEITHER, KIND_DATA_FIRST, KIND_MISSED,
                   KIND_LATE_DEADLINE};
      for (int n = kind_bag.size() - 1; n > 0; n--) begin
        int other;
        other           = int'(rng.below(n + 1));
        kind            = kind_bag[n];
        kind_bag[n]     = kind_bag[other];
        kind_bag[other] = kind;
      end
    end
    kind = kind_bag.pop_front();
    if (kind == KIND_NO_DATA && (banks_held() != 0 || held_back != null)) kind_bag.push_back(kind);
    else if (kind == KIND_MISSED && held_back != null) kind_bag.push_back(kind);
    else return kind;
  end
  return KIND_NEITHER;
endfunction

task automatic run_stray(input packet_kind_t kind, input bit far_deadline = 1'b0);
  queue_random_packet q;
  queue_random_packet group[$];
  q = new_case(kind, 0, 1'b0, far_deadline);
  group.push_back(q);
  host_push(q);
  case (kind)
    KIND_NO_CHANNEL: data_action(group);
    KIND_NO_DATA: channel_action(q);
    KIND_DATA_FIRST: begin
      data_action(group);
      channel_action(q);
    end
    KIND_MISSED: held_back = q;
    KIND_LATE_DEADLINE: begin
      channel_action(q);
      data_action(group);
    end
    default: ;
  endcase
endtask

// liveness: a packet sent as the spec asks is detected, whatever came before
task automatic expect_detected(input queue_random_packet q);
  int unsigned vectors;
  vectors = q.packet.n_sc * q.packet.n_sym;
  if (!q.data_ready || sb.ready_of(q.packet.id()) != vectors)
    fail($sformatf("queue_random: packet %02h has %0d of %0d vectors detected (host view %s)",
                   q.packet.id(), sb.ready_of(q.packet.id()), vectors,
                   q.data_ready ? "ready" : "not ready"));
endtask

task automatic run_good(input bit last_one);
  queue_random_packet q;
  queue_random_packet group[$];
  q = new_case(KIND_GOOD, 0, last_one);
  if (last_one) q.flagged[0] = 1'b1;
  group.push_back(q);
  host_push(q);
  channel_action(q);
  data_action(group);
  expect_detected(q);
endtask

// Two packets queued together. The first one's last flagged beats are
// missing, and the second one's beats follow at once.
task automatic run_pair();
  queue_random_packet first;
  queue_random_packet second;
  queue_random_packet group[$];
  side_outcome_t outcome[2];
  int k;
  first  = new_case(KIND_GOOD, rng.range(1, 2));
  second = new_case(KIND_GOOD);
  second.flagged[0] = 1'b1;
  group.push_back(first);
  group.push_back(second);
  host_push(first);
  host_push(second);

  begin_action();
  outcome[0] = expect_channel(first.packet.id(), first.packet.chan_total());
  outcome[1] = expect_channel(second.packet.id(), second.packet.chan_total());
  if (outcome[0] != OUTCOME_TAKEN || outcome[1] != OUTCOME_TAKEN)
    $fatal(1, "FAIL queue_random: pair %02h %02h without both banks", first.packet.id(),
           second.packet.id());
  k = chan_tlast_cycles.size();
  queue_chan(first.packet, first.channel_pace);
  queue_chan(second.packet, second.channel_pace);
  wait_chan_last(k, first.channel_end);
  wait_chan_last(k + 1, second.channel_end);
  wait_cycles(CFG.desc_depth + 6);
  checkpoint($sformatf("channels of %02h and %02h", first.packet.id(), second.packet.id()));
  end_action("channels");

  data_action(group);
  expect_detected(first);
  expect_detected(second);
endtask

task automatic test_queue_random();
  int unsigned packets;
  int unsigned sent;
  int unsigned round;
  int unsigned prior_wait_cycles;
  logic [31:0] settings;

  expected_queue.delete();
  departed_descs.delete();
  late_beats.delete();
  foreach (expected_events[n]) expected_events[n] = 0;
  channel_position = 0;
  data_position    = 0;
  next_order    = 0;
  last_event_known = 1'b1;
  last_event_value = '0;
  held_back        = null;
  longest_action   = 0;
  next_id          = 1 + rng.below(128);

  // Extrinsic LLRs with a nonzero a-priori scale, so that the model's LLRs
  // differ when a vector takes another beat than its own
  packets           = arg("PACKETS", 24);
  prior_wait_cycles = rng.range(16, 48);
  settings          = settings_word(rng.below(2), 1'b1, rng.range(1, 3), 127, rng.range(1, 4));
  write_settings(settings);
  apb_write(REG_PRIOR_WAIT, 32'(prior_wait_cycles));
  $display("queue_random: %0d packets, queue depth %0d, SETTINGS %h, PRIOR_WAIT %0d", packets,
           CFG.desc_depth, settings, prior_wait_cycles);

  // Rounds of three sorts in turn: a few stray descriptors of any kind, more
  // lingering ones than the queue holds, or a queue filled with descriptors
  // that are not stale yet. Each round ends with packets that must be detected.
  sent  = 0;
  round = rng.below(3);
  while (sent + 1 < packets) begin
    int unsigned burst;
    case (round % 3)
      0: begin
        burst = rng.range(2, 4);
        for (int unsigned n = 0; n < burst && sent + 2 < packets; n++) begin
          run_stray(pick_kind());
          sent++;
        end
      end
      1: begin
        burst = rng.range(CFG.desc_depth + 1, CFG.desc_depth + 2);
        for (int unsigned n = 0; n < burst && sent + 2 < packets; n++) begin
          run_stray(pick_lingering_kind());
          sent++;
        end
      end
      default: begin
        if (banks_held() == 0 && held_back == null && rng.below(2) == 0) begin
          run_stray(KIND_NO_DATA);
          sent++;
        end
        while (expected_queue.size() < CFG.desc_depth && sent + 2 < packets) begin
          run_stray(KIND_NEITHER, 1'b1);
          sent++;
        end
      end
    endcase
    if (sent + 3 <= packets && banks_held() == 0 && held_back == null &&
        (round % 3 == 0 || rng.below(3) == 0)) begin
      run_pair();
      sent += 2;
    end else begin
      run_good(1'b0);
      sent++;
    end
    round++;
  end

  // the last packet takes the late beats still held and any held-back packet
  run_good(1'b1);
  require(late_beats.size() == 0 && held_back == null,
          "queue_random: late beats or a held-back packet left at the end");
  require(bb_model_held(2) == 0 && u_prior_src.idle(),
          "queue_random: a-priori beats left at the end");

  foreach (departed_descs[k])
  $display("queue_random: %02h %s left, %0d skipped%s%s%s", departed_descs[k].id,
           kind_names[departed_descs[k].kind], departed_descs[k].skips,
           departed_descs[k].evicted ? ", evicted" : "",
           departed_descs[k].channel == CHANNEL_DROPPED ? ", channel dropped" : "",
           departed_descs[k].miss_raised ? ", missed" : "");
  foreach (expected_queue[k])
  $display("queue_random: %02h %s queued, %0d skipped%s", expected_queue[k].id,
           kind_names[expected_queue[k].kind], expected_queue[k].skips,
           expected_queue[k].miss_raised ? ", missed" : "");
  $display(
      "figures: queue_random %0d descriptors, %0d evicting pushes, %0d refused, %0d invalid, %0d late and %0d early a-priori beats, %0d held-back packets",
      next_order, pushes_evicting, pushes_refused, pushes_invalid, late_beats_sent,
      early_beats_sent, held_back_sent);
  $display(
      "figures: queue_random channels taken %0d, dropped %0d, framed %0d, held back %0d; data opened %0d, framed %0d, held back %0d",
      outcome_counts[0][OUTCOME_TAKEN], outcome_counts[0][OUTCOME_DROPPED],
      outcome_counts[0][OUTCOME_FRAMED], outcome_counts[0][OUTCOME_STUCK],
      outcome_counts[1][OUTCOME_TAKEN], outcome_counts[1][OUTCOME_FRAMED],
      outcome_counts[1][OUTCOME_STUCK]);
  $display(
      "figures: queue_random %0d checkpoints, %0d of them with LAST_EVENT, longest action %0d cycles (guard %0d)",
      checkpoints, last_event_checks, longest_action, DEADLINE_GUARD);
endtask
