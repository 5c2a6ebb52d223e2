// Constrained-random top-level test, included in the testbench module
/* verilator lint_off WIDTHEXPAND */  // counts mix int and longint on purpose
/* verilator lint_off BLKSEQ */  // the monitors keep their own state at the falling edge

localparam int unsigned STALL_TOLERANCE = 64;

// a-priori outcome of a flagged vector, as cover_prior numbers them
localparam int PRIOR_USED = 0;
localparam int PRIOR_OLDER = 1;
localparam int PRIOR_NEWER = 2;
localparam int PRIOR_TIMEOUT = 3;

// how the feeder treats the beat of one flagged vector
typedef enum int {
  FEED_NORMAL,
  FEED_STALE,
  FEED_MISSING,
  FEED_LATE,
  FEED_LATE_TIMEOUT
} bb_feed_t;

class bb_random_plan;
  bb_packet    packet;
  int unsigned syms;  // symbols per pass
  bit          iterative;  // a second, flagged pass
  bit          early_deadline;
  int          tlast_beat;
  int          extra_beats;
  int unsigned index_extra;  // vectors past N_sc in the last symbol
  bit          stall;
  int unsigned stall_length;
  int unsigned stall_target;  // vector that should be the first one over the tolerance
  bb_pace      rx_pace;
  bb_pace      channel_pace;
  bb_feed_t    feed[];
  int unsigned ticket;
  bit          cancelled;  // a reset came before the data
endclass

// what the bench knows of each packet id
typedef struct {
  int unsigned n_s;
  int unsigned n_rx;
  int unsigned mods[BB_STREAMS];
  bit          norm_linf;
  bit          extrinsic;
  bit          qr_mmse;
  bit          sampled;
} bb_random_info_t;

typedef struct {
  longint      cycle;
  int unsigned pkt;
  int unsigned symbol;
  int unsigned subcarrier;
} bb_arrival_t;

typedef struct {
  longint      cycle;
  int unsigned first_pkt;
  int unsigned first_symbol;
  int unsigned position;
} bb_marker_seen_t;

bb_random_info_t random_info[int];
int              prior_plan[longint];
longint          rx_port_cycle[longint];
int unsigned     rx_tlast_sc[longint];
int unsigned     out_of_symbol[longint];
int unsigned     rx_count[int];
bb_arrival_t     arrivals[$];
bb_marker_seen_t markers_seen[$];

// host view of settings and PRIOR_WAIT
logic [31:0]     current_settings;
int unsigned     prior_wait;

int unsigned     shape_mod[2][BB_STREAMS];  // by antenna count 4, 8

// The QR mode of each packet comes from a generator of its own, so the
// other draws of a seed stay as they were before the mode existed.
bb_rng           mode_rng;

// pipeline bookkeeping
int unsigned     launches_active;
int unsigned     next_ticket;
int unsigned     serving_ticket;
bit              stall_busy;
bit              sink_guard;

// counts the model leaves to the bench, since reset
longint          deadline_total;
longint          deadline_clear_base;
longint          deadline_w1c_base;
longint          overrun_clear_base;
longint          overrun_w1c_base;
logic [31:0]     counts_seen[BB_EVENTS];

function automatic longint vector_key(input int unsigned pkt, input int unsigned symbol,
                                      input int unsigned subcarrier);
  return (longint'(pkt) << 24) | (longint'(symbol) << 12) | longint'(subcarrier);
endfunction

function automatic longint symbol_key(input int unsigned pkt, input int unsigned symbol);
  return (longint'(pkt) << 12) | longint'(symbol);
endfunction

function automatic void random_state_reset();
  out_of_symbol.delete();
  prior_plan.delete();
  markers_seen.delete();
  arrivals.delete();
  // stalls are kept by cycle number, which restarts at reset
  stall_start.delete();
  stall_length.delete();
  deadline_total      = 0;
  deadline_clear_base = 0;
  deadline_w1c_base   = 0;
  overrun_clear_base  = sb.dropped;
  overrun_w1c_base    = sb.dropped;
  foreach (counts_seen[n]) counts_seen[n] = 0;
  current_settings = SETTINGS_RESET;
  prior_wait       = PRIOR_WAIT_RESET;
endfunction

// Output and input view of the random test
function automatic void random_output(input logic [319:0] data, input logic [103:0] user_bits);
  bb_llr_user_t user;
  longint key;
  user = bb_llr_user_t'(user_bits);

  // overrun position from the first affected symbol
  if (user.flags.marker) begin
    bb_marker_t m;
    bb_marker_seen_t seen;
    int position;
    m                  = bb_marker_t'(data[$bits(bb_marker_t)-1:0]);
    key                = symbol_key(m.first_pkt, m.first_symbol);
    seen.cycle         = cyc;
    seen.first_pkt     = m.first_pkt;
    seen.first_symbol  = m.first_symbol;
    seen.position      = out_of_symbol.exists(key) ? out_of_symbol[key] : 0;
    markers_seen.push_back(seen);
    if (seen.position == 0) position = 0;
    else if (rx_tlast_sc.exists(key) && seen.position == rx_tlast_sc[key]) position = 2;
    else position = 1;
    cover_overrun(position);
    return;
  end

  key = symbol_key(user.pkt_id, user.symbol);
  if (!out_of_symbol.exists(key)) out_of_symbol[key] = 0;
  out_of_symbol[key]++;

  // shape and settings of a packet that was detected
  if (!user.flags.not_ready && !user.flags.index_err && random_info.exists(int'(user.pkt_id)) &&
      !random_info[int'(user.pkt_id)].sampled) begin
    bb_random_info_t info;
    info = random_info[int'(user.pkt_id)];
    for (int j = 0; j < int'(info.n_s); j++) cover_shape(info.n_s, info.mods[j], info.n_rx);
    cover_qr_mode(info.n_s, info.n_rx, info.qr_mmse);
    cover_settings(info.norm_linf, info.extrinsic);
    random_info[int'(user.pkt_id)].sampled = 1'b1;
  end

  // a-priori outcome against the plan
  key = vector_key(user.pkt_id, user.symbol, user.subcarrier);
  if (prior_plan.exists(key)) begin
    int outcome;
    bit used;
    outcome = prior_plan[key];
    used    = (outcome == PRIOR_USED || outcome == PRIOR_OLDER);
    if (user.flags.apriori_used !== used || user.flags.apriori_err !== !used)
      fail($sformatf(
           "a-priori: pkt %0d sym %0d sc %0d planned %s, flags used %b error %b",
           user.pkt_id,
           user.symbol,
           user.subcarrier,
           prior_names[outcome],
           user.flags.apriori_used,
           user.flags.apriori_err
           ));
    else cover_prior(outcome);
    prior_plan.delete(key);
  end
endfunction

always @(negedge clk) begin
  if (in_reset) begin
    if (cover_active) random_state_reset();
  end else if (cover_active) begin
    if (rx_tvalid && rx_tready) begin
      bb_rx_user_t user;
      bb_arrival_t arrival;
      user = bb_rx_user_t'(rx_tuser);
      rx_port_cycle[vector_key(user.pkt_id, user.symbol, user.subcarrier)] = cyc;
      if (rx_tlast) rx_tlast_sc[symbol_key(user.pkt_id, user.symbol)] = user.subcarrier;
      if (!rx_count.exists(int'(user.pkt_id))) rx_count[int'(user.pkt_id)] = 0;
      rx_count[int'(user.pkt_id)]++;
      arrival.cycle      = cyc;
      arrival.pkt        = user.pkt_id;
      arrival.symbol     = user.symbol;
      arrival.subcarrier = user.subcarrier;
      arrivals.push_back(arrival);
      if (arrivals.size() > 4096) void'(arrivals.pop_front());
    end
    if (llr_tvalid && llr_tready) random_output(llr_tdata, llr_tuser);
  end
end

// Sink pacing: random TREADY between the checked stalls
task automatic sink_pacing();
  int unsigned choices[5] = '{100, 100, 90, 75, 50};
  forever begin
    wait_cycles(rng.range(100, 400));
    sink_ready_percent = sink_guard ? 100 : choices[sink_rng.below(5)];
  end
endtask

// Settings change only while no channel start can be in its input slice.
// The copy into the packet context happens when the start beat leaves the
// slice, which can be a few edges after its port transfer or later while
// it waits for a bank, so the bench writes only once every channel beat is
// taken and queues the next channel after the write.
task automatic wait_channel_idle();
  do @(negedge clk); while (!u_chan_src.idle());
  wait_cycles(4);
endtask

function automatic logic [31:0] random_settings();
  int unsigned shift;
  int unsigned clip;
  shift = (rng.below(4) == 0) ? rng.range(0, 8) : rng.range(1, 3);
  clip  = (rng.below(8) == 0) ? rng.range(0, 4) : rng.range(20, 127);
  return settings_word(rng.below(2), rng.below(2), shift, clip, rng.below(8));
endfunction

task automatic change_settings();
  current_settings = random_settings();
  write_settings(current_settings);
endtask

// PRIOR_WAIT changes only with no flagged vector in flight
task automatic change_prior_wait();
  prior_wait = rng.range(100, 400);
  apb_write(REG_PRIOR_WAIT, 32'(prior_wait));
  apb_check(REG_PRIOR_WAIT, 32'(prior_wait), "PRIOR_WAIT read back");
endtask

function automatic void remember(input bb_packet p);
  bb_random_info_t info;
  info.n_s = p.n_s;
  info.n_rx = p.n_rx;
  foreach (info.mods[j]) info.mods[j] = p.mods[j];
  info.norm_linf        = current_settings[0];
  info.extrinsic        = current_settings[1];
  info.qr_mmse          = p.desc.qr_mmse;
  info.sampled          = 1'b0;
  random_info[p.id()] = info;
endfunction

// Plan of one packet
function automatic bb_random_plan plan_packet(input bit stall = 1'b0, input bit plain = 1'b0);
  bb_random_plan plan;
  int unsigned mods[BB_STREAMS];
  int unsigned n_s;
  int unsigned n_sc;
  int unsigned n_rx;
  int unsigned pick;
  plan = new;
  n_s  = rng.range(1, 4);
  n_rx = (rng.below(2) == 0) ? 4 : 8;
  random_mods(n_s, mods);
  // stream 0 takes the modulations in turn for each shape, so that every
  // shape meets every modulation within a run
  mods[0] = shape_mod[n_rx/8][n_s-1] % MODULATIONS;
  shape_mod[n_rx/8][n_s-1]++;
  // an absent stream's modulation field is not checked
  for (int j = int'(n_s); j < BB_STREAMS; j++)
    if (rng.below(4) == 0) mods[j] = rng.range(MODULATIONS, 7);

  pick = rng.below(20);
  if (stall) n_sc = rng.range(72, 100);
  else if (pick == 0) n_sc = 1;
  else if (pick < 7) n_sc = rng.range(2, 15);
  else if (pick < 18) n_sc = rng.range(16, 40);
  else n_sc = rng.range(41, 96);

  plan.syms         = stall ? 2 : rng.range(1, 2);
  plan.iterative    = !stall && !plain && n_sc >= 16 && rng.below(3) == 0;
  plan.packet       = new_packet(n_sc, plan.syms * (plan.iterative ? 2 : 1), n_s, mods,
                                 4.0 + 5.0 * real'(max_mod(mods, n_s)) + real'(rng.range(-2, 6)),
                                 n_rx);
  plan.packet.desc.qr_mmse = mode_rng.below(2) == 1;
  // a coarser mantissa under a larger exponent now and then
  if (rng.below(4) == 0) begin
    int unsigned g_exp;
    g_exp = plan.packet.desc.g_exp + rng.range(1, 3);
    if (g_exp > 7) g_exp = 7;
    plan.packet.set_noise(1.0 / plan.packet.sigma, g_exp);
  end
  // entries 4 to 7 of a 4-antenna packet's vectors are ignored, whatever they hold
  if (n_rx == 4) plan.packet.fill_absent = (rng.below(2) == 0);
  plan.tlast_beat   = -1;
  plan.extra_beats  = 0;
  plan.index_extra  = 0;
  plan.stall        = stall;
  plan.channel_pace = (rng.below(3) == 0) ? full_rate() : chan_pace();
  plan.rx_pace      = stall ? full_rate() : (rng.below(3) == 0) ? full_rate() : line_pace();
  if (!stall && !plain) begin
    pick = rng.below(12);
    if (pick == 0 && plan.packet.chan_total() > 1)
      plan.tlast_beat = rng.range(0, plan.packet.chan_total() - 2);
    else if (pick == 1) plan.extra_beats = rng.range(1, 4);
    else if (pick == 2) plan.index_extra = rng.range(1, 3);
    plan.early_deadline = (rng.below(8) == 0);
  end
  if (plan.early_deadline) plan.packet.desc.deadline = '0;
  else if (rng.below(2) == 0) plan.packet.desc.deadline = 64'(sb.stamp_of(cyc) + 1_000_000_000);
  if (plan.iterative) plan_feed(plan);
  return plan;
endfunction

// Beats of the flagged pass. Faults keep two normal beats on either side,
// so each vector's outcome follows from its own beat alone.
function automatic void plan_feed(input bb_random_plan plan);
  int unsigned total;
  int unsigned n_sc;
  n_sc      = plan.packet.n_sc;
  total     = plan.syms * n_sc;
  plan.feed = new[total];
  foreach (plan.feed[k]) plan.feed[k] = FEED_NORMAL;
  for (int k = 2; k + 2 < int'(total); k++) begin
    if (plan.feed[k-1] != FEED_NORMAL || plan.feed[k-2] != FEED_NORMAL) continue;
    case (rng.below(16))
      0: if (k % n_sc != 0) plan.feed[k] = FEED_STALE;
      1: plan.feed[k] = FEED_MISSING;
      2: plan.feed[k] = FEED_LATE;
      3: plan.feed[k] = FEED_LATE_TIMEOUT;
      default: ;
    endcase
  end
  // the last beat missing waits out PRIOR_WAIT
  if (rng.below(3) == 0) plan.feed[total-1] = FEED_MISSING;
endfunction

function automatic int feed_outcome(input bb_random_plan plan, input int k);
  int unsigned total;
  total = plan.feed.size();
  case (plan.feed[k])
    FEED_STALE: return PRIOR_OLDER;
    FEED_MISSING: return (k == int'(total) - 1) ? PRIOR_TIMEOUT : PRIOR_NEWER;
    FEED_LATE_TIMEOUT: return PRIOR_TIMEOUT;
    default: return (k > 0 && plan.feed[k-1] == FEED_LATE_TIMEOUT) ? PRIOR_OLDER : PRIOR_USED;
  endcase
endfunction

// A-priori beats of one packet, in packet order. Late beats wait for their
// vector's port transfer, so the wait at the join is the beat's gap.
task automatic feed_prior(input bb_random_plan plan, input int unsigned first_sym);
  bb_packet p;
  bb_pace pace;
  int unsigned n_sc;
  int unsigned total;
  longint key;
  p     = plan.packet;
  n_sc  = p.n_sc;
  total = plan.feed.size();
  pace  = (rng.below(2) == 0) ? full_rate() : prior_pace();
  while (serving_ticket != plan.ticket) @(negedge clk);

  for (int k = 0; k < int'(total); k++) begin
    int unsigned sym;
    int unsigned sc;
    bb_beat b;
    sym = first_sym + unsigned'(k) / n_sc;
    sc  = unsigned'(k) % n_sc;
    prior_plan[vector_key(p.id(), sym, sc)] = feed_outcome(plan, k);
    case (plan.feed[k])
      FEED_MISSING: ;
      FEED_STALE: begin
        b     = p.prior_beat(rng, sym, sym - plan.syms, 0);
        b.gap = 0;
        u_prior_src.push(b);
        b     = p.prior_beat(rng, sym, sym - plan.syms, sc);
        b.gap = 0;
        u_prior_src.push(b);
      end
      FEED_LATE, FEED_LATE_TIMEOUT: begin
        key = vector_key(p.id(), sym, sc);
        do @(negedge clk); while (!rx_port_cycle.exists(key));
        b = p.prior_beat(rng, sym, sym - plan.syms, sc);
        if (plan.feed[k] == FEED_LATE) b.gap = rng.range(1, prior_wait - 20);
        else b.gap = prior_wait + rng.range(30, 60);
        u_prior_src.push(b);
      end
      default: begin
        b     = p.prior_beat(rng, sym, sym - plan.syms, sc);
        b.gap = pace.next_gap(rng);
        u_prior_src.push(b);
      end
    endcase
  end

  // the next packet's beats must not meet a vector still waiting out PRIOR_WAIT
  key = vector_key(p.id(), first_sym + plan.syms - 1, n_sc - 1);
  do @(negedge clk); while (!rx_port_cycle.exists(key));
  if (plan.feed[total-1] == FEED_MISSING) wait_cycles(prior_wait + 40);
  serving_ticket++;
endtask

// Checked stall: TREADY low for stall_length cycles, placed so that the
// 65th vector presented during it is stall_target. A drop must happen
// exactly when more than 64 vectors are presented in the stall.
task automatic check_stall(input bb_random_plan plan);
  bb_packet p;
  longint first;
  longint start;
  longint finish;
  int presented;
  int over;
  bit found;
  bb_marker_seen_t marker;
  p = plan.packet;
  do @(negedge clk); while (!rx_port_cycle.exists(vector_key(p.id(), 0, 0)));
  first = rx_port_cycle[vector_key(p.id(), 0, 0)];
  start = first + LATENCY + longint'(plan.stall_target) - STALL_TOLERANCE;
  add_stall(start, plan.stall_length);
  finish = first + LATENCY + 2 * p.n_sc * p.n_sym + plan.stall_length + 100;
  wait_until_cycle(finish);

  presented = 0;
  over      = -1;
  foreach (arrivals[k]) begin
    if (arrivals[k].cycle + LATENCY >= start &&
        arrivals[k].cycle + LATENCY < start + plan.stall_length) begin
      presented++;
      if (presented == STALL_TOLERANCE + 1) over = k;
    end
  end
  found = 1'b0;
  foreach (markers_seen[m])
  if (markers_seen[m].first_pkt == p.id() && !found) begin
    marker = markers_seen[m];
    found  = 1'b1;
  end
  $display("stall of %0d cycles at %0d, first vector at %0d, target %0d: %0d vectors presented, marker %0b",
           plan.stall_length, start, first, plan.stall_target, presented, found);
  if (presented > int'(STALL_TOLERANCE)) begin
    if (!found) fail($sformatf("stall of %0d cycles: %0d vectors in it but no marker",
                               plan.stall_length, presented));
    else if (marker.first_symbol != arrivals[over].symbol ||
             marker.position != arrivals[over].subcarrier)
      fail($sformatf(
           "stall of %0d cycles: first drop at sym %0d sc %0d, expected sym %0d sc %0d",
           plan.stall_length,
           marker.first_symbol,
           marker.position,
           arrivals[over].symbol,
           arrivals[over].subcarrier
           ));
  end else if (found) begin
    fail($sformatf("stall of %0d cycles: %0d vectors in it, within the tolerance, but a marker",
                   plan.stall_length, presented));
  end
  cover_stall(plan.stall_length);
endtask

// Data of a launched packet once its channel is in, then the a-priori
// beats and the stall check
task automatic run_data(input bb_random_plan plan, input int k);
  bb_packet p;
  longint t;
  longint start;
  p = plan.packet;
  wait_chan_last(k, t);
  start = qr_ready_cycle(p, t) + rng.range(0, 30);
  if (plan.cancelled) return;
  if (plan.stall) begin
    // The buffer must be empty when the stall begins, and no flagged vector
    // may still wait at the join, which would hold the stream.
    do @(negedge clk);
    while (sb.accepted.size() != 0 || !u_rx_src.idle() || bb_model_held(1) != 0 ||
           serving_ticket != next_ticket);
    if (start < cyc + 2) start = cyc + 2;
  end
  if (plan.index_extra == 0) begin
    queue_symbols(p, 0, plan.syms, plan.rx_pace, start);
  end else begin
    if (plan.syms > 1) queue_symbols(p, 0, plan.syms - 1, plan.rx_pace, start);
    queue_symbols(p, plan.syms - 1, 1, plan.rx_pace, (plan.syms > 1) ? -1 : start, 1'b0, -1,
                  p.n_sc + plan.index_extra);
  end
  if (plan.iterative) begin
    queue_symbols(p, plan.syms, plan.syms, plan.rx_pace, -1, 1'b1, 0);
    feed_prior(plan, plan.syms);
  end
  if (plan.stall) begin
    check_stall(plan);
    sink_guard = 1'b0;
    stall_busy = 1'b0;
  end
endtask

// Channel, then data at the end of the QR time and the a-priori beats.
// The call returns once the channel is in, the rest runs on its own.
task automatic launch(input bb_random_plan plan, input bit wait_channel = 1'b1);
  bb_packet p;
  int k;
  int first_beat;
  longint channel_end;
  longint deadline_cycle;
  p = plan.packet;
  while (stall_busy) @(negedge clk);
  if (plan.stall) begin
    stall_busy         = 1'b1;
    sink_guard         = 1'b1;
    sink_ready_percent = 100;
  end
  wait_channel_idle();
  if (rng.below(3) == 0) change_settings();
  remember(p);
  if (plan.early_deadline) begin
    deadline_cycle  = cyc + rng.range(50, 150);
    p.desc.deadline = 64'(sb.stamp_of(deadline_cycle));
    deadline_total++;
  end
  push_packet(p);

  k          = chan_tlast_cycles.size();
  first_beat = u_chan_src.pending.size();
  queue_chan(p, plan.channel_pace, plan.tlast_beat, plan.extra_beats);
  if (plan.early_deadline)
    u_chan_src.pending[first_beat].at_cycle = deadline_cycle + rng.range(5, 60);
  if (plan.iterative) begin
    plan.ticket = next_ticket;
    next_ticket++;
  end
  launches_active++;

  fork
    begin
      run_data(plan, k);
      launches_active--;
    end
  join_none

  if (wait_channel) wait_chan_last(k, channel_end);
endtask

// Checked stalls of a run, in this order: over the tolerance with the first
// drop at the start, in the middle and at the end of a symbol, then below
// and at the tolerance
function automatic bb_random_plan stall_plan(input int kind);
  bb_random_plan plan;
  int unsigned n_sc;
  plan = plan_packet(1'b1);
  n_sc = plan.packet.n_sc;
  case (kind)
    3: plan.stall_length = rng.range(8, STALL_TOLERANCE - 1);
    4: plan.stall_length = STALL_TOLERANCE;
    default: plan.stall_length = rng.range(STALL_TOLERANCE + 1, 150);
  endcase
  case (kind)
    0: plan.stall_target = n_sc;
    1: plan.stall_target = rng.range(STALL_TOLERANCE, n_sc - 2);
    2: plan.stall_target = n_sc - 1;
    default: plan.stall_target = rng.range(STALL_TOLERANCE, 2 * n_sc - 2);
  endcase
  return plan;
endfunction

task automatic wait_quiet();
  while (launches_active != 0 || serving_ticket != next_ticket || stall_busy) @(negedge clk);
  drain();
endtask

// Events: the model's counts through check_events, the bench's own for
// DEADLINE_MISS and OVERRUN, which the model leaves open
task automatic check_random_events();
  logic [31:0] status;
  check_events();
  if (longint'(counts_read[BB_EV_DEADLINE_MISS]) != deadline_total - deadline_clear_base)
    fail($sformatf("DEADLINE_MISS count %0d, expected %0d", counts_read[BB_EV_DEADLINE_MISS],
                   deadline_total - deadline_clear_base));
  if (longint'(counts_read[BB_EV_OVERRUN]) != sb.dropped - overrun_clear_base)
    fail($sformatf("OVERRUN count %0d, expected %0d", counts_read[BB_EV_OVERRUN],
                   sb.dropped - overrun_clear_base));
  apb_read(REG_STATUS, status);
  if (status[BB_EV_DEADLINE_MISS] !== (deadline_total > deadline_w1c_base))
    fail($sformatf("STATUS %h: DEADLINE_MISS bit with %0d misses since the last clear", status,
                   deadline_total - deadline_w1c_base));
  if (status[BB_EV_OVERRUN] !== (sb.dropped > overrun_w1c_base))
    fail($sformatf("STATUS %h: OVERRUN bit with %0d drops since the last clear", status,
                   sb.dropped - overrun_w1c_base));
  for (int n = 0; n < BB_EVENTS; n++) begin
    if (counts_read[n] > counts_seen[n]) cover_event(n);
    counts_seen[n] = counts_read[n];
  end
endtask

// quiet point: events, then W1C, counter clear, IRQ_ENABLE and PRIOR_WAIT
task automatic episode_check();
  logic [31:0] mask;
  wait_quiet();
  check_random_events();
  if (rng.below(2) == 0) begin
    mask = 32'(rng.below(1 << BB_EVENTS));
    apb_write(REG_STATUS, mask);
    if (mask[BB_EV_DEADLINE_MISS]) deadline_w1c_base = deadline_total;
    if (mask[BB_EV_OVERRUN]) overrun_w1c_base = sb.dropped;
  end
  if (rng.below(3) == 0) begin
    apb_write(REG_CTRL, 32'h3);
    deadline_clear_base = deadline_total;
    overrun_clear_base  = sb.dropped;
    foreach (counts_seen[n]) counts_seen[n] = 0;
  end
  apb_write(REG_IRQ_ENABLE, 32'(rng.below(1 << BB_EVENTS)));
  if (rng.below(2) == 0) change_prior_wait();
  check_random_events();
endtask

// Descriptor errors with a full queue, skips on both sides, a dropped
// channel, framing drops and bad descriptors
task automatic episode_errors();
  bb_packet group[4];
  bb_desc_t bad;
  bit accepted;
  bit a_has_channel;
  bit c_has_data;
  bb_beat bogus[$];
  bb_packet stray;
  longint data_at;
  longint t;
  int k;
  wait_quiet();

  for (int n = rng.range(1, 3); n > 0; n--) begin
    bad = group_desc_template();
    case (rng.below(7))
      0: bad.n_sc = 0;
      1: bad.n_sc = 13'(rng.range(4097, 8191));
      2: bad.n_sym = 0;
      3: bad.n_streams = 0;
      4: bad.n_streams = 3'(rng.range(5, 7));
      5: bad.n_rx = bad_antenna_count();
      default: bad.mods[rng.below(bad.n_streams)] = 3'(rng.range(MODULATIONS, 7));
    endcase
    push_desc(bad, accepted);
    require(!accepted, "errors: the model took an invalid descriptor");
  end

  foreach (group[g]) begin
    int unsigned mods[BB_STREAMS];
    int unsigned n_s;
    int unsigned n_sc;
    int unsigned n_sym;
    int unsigned n_rx;
    n_s = rng.range(1, 4);
    random_mods(n_s, mods);
    n_sc     = rng.range(4, 10);
    n_sym    = rng.range(1, 2);
    n_rx     = (rng.below(2) == 0) ? 4 : 8;
    group[g] = new_packet(n_sc, n_sym, n_s, mods, -1.0, n_rx);
    group[g].desc.qr_mmse = mode_rng.below(2) == 1;
    remember(group[g]);
    push_packet(group[g]);
  end
  push_desc(group[0].desc, accepted);
  require(!accepted, "errors: the model took a push to a full queue");
  apb_check(REG_QUEUE_STATUS, 32'd4, "QUEUE_STATUS with a full queue");

  // A is skipped by the channel side or served, B is served, C's data is
  // skipped, D's data ends before its channel starts
  // at least one of the two skips
  a_has_channel = rng.below(2);
  c_has_data    = a_has_channel ? 1'b0 : rng.below(2);
  stray         = new_packet(3, 1, 1, '{0, 0, 0, 0});
  stray.chan_beats(bogus, rng, chan_pace());
  k = chan_tlast_cycles.size();
  if (a_has_channel) begin
    queue_chan(group[0], chan_pace());
    k++;
  end
  foreach (bogus[n]) u_chan_src.push(bogus[n]);
  // B's channel ends early or late
  if (rng.below(2) == 0) queue_chan(group[1], chan_pace(), -1, rng.range(1, 3));
  else queue_chan(group[1], chan_pace(), rng.range(0, group[1].chan_total() - 2));
  queue_chan(group[2], chan_pace());

  // Every vector comes once its channel is READY, or is not ready by any
  // timing, because the model counts NOT_READY only where the QR time
  // cannot decide it.
  wait_chan_last(k + 1, t);
  data_at = qr_ready_cycle(group[1], t) + 10;
  if (qr_ready_cycle(group[0], t) + 10 > data_at) data_at = qr_ready_cycle(group[0], t) + 10;
  bogus.delete();
  stray.symbol_beats(bogus, rng, line_pace(), 1, 1, 1'b0);
  foreach (bogus[n]) begin
    if (n == 0) bogus[n].at_cycle = data_at;
    u_rx_src.push(bogus[n]);
  end
  queue_symbols(group[0], 0, group[0].n_sym, line_pace());
  queue_symbols(group[1], 0, group[1].n_sym - 1, line_pace());
  queue_symbols(group[1], group[1].n_sym - 1, 1, line_pace(), -1, 1'b0, -1,
                group[1].n_sc + rng.range(1, 3));
  wait_chan_last(k + 2, t);
  if (c_has_data) queue_symbols(group[2], 0, group[2].n_sym, line_pace(),
                                qr_ready_cycle(group[2], t) + 10);
  queue_symbols(group[3], 0, group[3].n_sym, line_pace());

  // D's channel once its data is all in
  do @(negedge clk); while (!u_rx_src.idle());
  wait_cycles(20);
  queue_chan(group[3], chan_pace());
  wait_quiet();
  apb_check(REG_QUEUE_STATUS, 32'd0, "QUEUE_STATUS after the group");
  check_random_events();
endtask

// an antenna count code other than 4 and 8
function automatic logic [BB_NRX_W-1:0] bad_antenna_count();
  int unsigned code;
  do code = rng.below(1 << BB_NRX_W); while (code == 4 || code == 8);
  return code[BB_NRX_W-1:0];
endfunction

function automatic bb_desc_t group_desc_template();
  bb_desc_t d;
  d              = '0;
  d.pkt_id       = 8'(rng.below(256));
  d.n_sc         = 13'(rng.range(1, 4096));
  d.n_sym        = 16'(rng.range(1, 8));
  d.n_streams    = 3'(rng.range(1, 4));
  d.n_rx         = BB_NRX_4;
  for (int j = 0; j < BB_STREAMS; j++) d.mods[j] = 3'(rng.below(MODULATIONS));
  d.g        = 16'(rng.range(1, 65535));
  d.g_exp    = 3'(rng.below(1 << BB_G_EXP_W));
  d.deadline = '1;
  return d;
endfunction

// Reset at a chosen place of a packet, the sources running on
task automatic episode_reset(input int target);
  bb_random_plan plan;
  bb_packet p;
  int position;
  int unsigned total;
  longint beats_before;
  int k;
  wait_quiet();
  // the counters before the reset clears them
  check_random_events();
  do plan = plan_packet(1'b0, 1'b1); while (plan.packet.n_s * plan.packet.n_sc < 8);
  p    = plan.packet;
  total = p.n_sc * p.n_sym;
  case (target)
    0: ;
    1: begin
      beats_before = chan_beats;
      k            = chan_tlast_cycles.size();
      launch(plan, 1'b0);
      do @(negedge clk); while (chan_beats < beats_before + 1 && chan_tlast_cycles.size() == k);
      wait_cycles(rng.range(0, 3));
      // the rest of the channel is dropped, and an opening vector would wait for a descriptor
      plan.cancelled = 1'b1;
    end
    5: begin
      launch(plan);
      do @(negedge clk); while (!u_rx_src.idle() || launches_active != 0);
      wait_cycles(rng.range(1, LATENCY - 10));
    end
    default: begin
      int unsigned goal;
      launch(plan);
      goal = (total * unsigned'(target - 2)) / 3 + total / 6 + 1;
      if (goal >= total) goal = total - 1;
      if (goal == 0) goal = 1;
      do @(negedge clk);
      while (!(rx_count.exists(p.id()) && rx_count[p.id()] >= goal) &&
             !(launches_active == 0 && u_rx_src.idle()));
    end
  endcase

  // where the reset landed, as the bench saw it
  if (target != 0 && chan_beats > 0 && !u_chan_src.idle() && !rx_count.exists(p.id()))
    position = 1;
  else if (rx_count.exists(p.id()) && rx_count[p.id()] < total)
    position = 2 + int'((rx_count[p.id()] * 3) / total);
  else if (sb.accepted.size() != 0) position = 5;
  else position = 0;
  $display("reset at cycle %0d, %s", cyc, reset_position_names[position]);
  cover_reset(position);
  do_reset(rng.range(1, 5));

  // first cycle after reset: a register access
  do @(negedge clk); while (next_cycle != 0);
  if (rng.below(2) == 0) apb_check(REG_SETTINGS, SETTINGS_RESET, "SETTINGS after reset");
  else apb_check(REG_PRIOR_WAIT, PRIOR_WAIT_RESET, "PRIOR_WAIT after reset");
endtask

// Load the time base and read it back. The load shows in the cycle after
// the access cycle, a read returns the value of its setup cycle.
task automatic load_time_base(input longint unsigned value);
  longint c;
  longint t;
  longint unsigned expected;
  apb_write(REG_TIME_LOAD_LO, value[31:0]);
  apb_write(REG_TIME_LOAD_HI, value[63:32]);
  wait_cycles(1);
  c = cyc;
  apb_write(REG_TIME_CMD, 32'h1);
  wait_cycles(1);
  t        = cyc;
  expected = value + 64'(t + 1 - (c + 3));
  apb_check(REG_TIME_LO, expected[31:0], "TIME_LO after a load");
  apb_check(REG_TIME_HI, expected[63:32], "TIME_HI after a load");
endtask

// A load while a packet's vectors are under way: the vectors before it keep
// their stamps, the ones after count from the loaded value
task automatic episode_load_under_traffic();
  bb_random_plan plan;
  bb_packet p;
  longint unsigned value;
  plan = plan_packet(1'b0, 1'b1);
  p    = plan.packet;
  launch(plan);
  do @(negedge clk);
  while (!(rx_count.exists(p.id()) && rx_count[p.id()] * 2 >= p.n_sc * p.n_sym) &&
         !(launches_active == 0 && u_rx_src.idle()));
  value = 64'(sb.stamp_of(cyc)) + 64'(rng.range(0, 1_000_000));
  if (rng.below(2) == 0 && value > 2_000_000) value -= 64'd2_000_000;
  load_time_base(value);
endtask

// At the end, loads against deadlines: one past a pending deadline, one
// before a deadline that the counting then reaches, one far beyond
task automatic episode_time_load();
  bb_desc_t d;
  bit accepted;
  logic [31:0] value;
  longint c;
  longint unsigned loaded;
  wait_quiet();

  // TIME_LO returns the value in the setup cycle
  wait_cycles(1);
  c = cyc;
  apb_read(REG_TIME_LO, value);
  require(value == 32'(sb.stamp_of(c + 1)), $sformatf(
          "TIME_LO %0d, read with setup in cycle %0d", value, c + 1));

  d          = group_desc_template();
  d.deadline = 64'(sb.stamp_of(cyc) + 5000);
  push_desc(d, accepted);
  require(accepted, "time load: the model refused a descriptor");
  loaded = 64'(sb.stamp_of(cyc) + 100000) | (64'(rng.below(4)) << 32);
  load_time_base(loaded);
  deadline_total++;

  d          = group_desc_template();
  d.deadline = 64'(sb.stamp_of(cyc) + 300);
  push_desc(d, accepted);
  deadline_total++;
  d          = group_desc_template();
  d.deadline = 64'(sb.stamp_of(cyc) + 1_000_000_000);
  push_desc(d, accepted);
  wait_cycles(400);
  check_random_events();
  do_reset(2);
endtask

task automatic test_random();
  int unsigned packets;
  int unsigned episodes[$];
  int unsigned resets;
  int unsigned stalls;
  int unsigned loads;
  int unsigned first_reset;
  int unsigned stall_index;

  cover_declare();
  random_state_reset();
  mode_rng = new(seed ^ 64'h4D4D_5345_5152_0000);
  foreach (shape_mod[a, n]) shape_mod[a][n] = rng.below(MODULATIONS);
  packets     = arg("PACKETS", 10);
  resets      = arg("RESETS", 3);
  stalls      = arg("STALLS", 5);
  loads       = arg("LOADS", 2);
  first_reset = arg("FIRST_RESET", rng.below(6));
  stall_index = 0;

  // episode list: 0 packet, 1 stall, 2 errors, 3 reset, 4 check, 5 time load
  for (int n = 0; n < int'(packets); n++) episodes.push_back(0);
  for (int n = 0; n < int'(stalls); n++) episodes.push_back(1);
  episodes.push_back(2);
  for (int n = 0; n < int'(resets); n++) episodes.push_back(3);
  episodes.push_back(4);
  episodes.push_back(4);
  for (int n = 0; n < int'(loads); n++) episodes.push_back(5);
  for (int n = episodes.size() - 1; n > 0; n--) begin
    int unsigned other;
    int unsigned swap;
    other           = rng.below(n + 1);
    swap            = episodes[n];
    episodes[n]     = episodes[other];
    episodes[other] = swap;
  end

  change_settings();
  change_prior_wait();
  apb_write(REG_IRQ_ENABLE, 32'(rng.below(1 << BB_EVENTS)));
  fork
    sink_pacing();
  join_none

  foreach (episodes[e]) begin
    case (episodes[e])
      0: launch(plan_packet());
      1: begin
        launch(stall_plan(stall_index % 5));
        stall_index++;
      end
      2: episode_errors();
      3: begin
        episode_reset(first_reset);
        first_reset = (first_reset + 1) % 6;
      end
      4: episode_check();
      default: episode_load_under_traffic();
    endcase
  end

  episode_check();
  episode_time_load();
  launch(plan_packet(1'b0, 1'b1));
  wait_quiet();
  check_random_events();
endtask
