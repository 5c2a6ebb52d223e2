// Banks taken from packets whose data has not come, included in the testbench module

// every channel transfer, by cycle
longint chan_transfers[$];

always @(negedge clk) if (!in_reset && chan_tvalid && chan_tready) chan_transfers.push_back(cyc);

// Two 4x1 QPSK packets of two subcarriers claim both banks. Returns once
// both are READY.
task automatic hold_both_banks(input int unsigned id_a, input int unsigned id_b,
                               output bb_packet a, output bb_packet b,
                               input logic [63:0] deadline_b = '1);
  longint t;
  int k;
  next_id = id_a;
  a = new_packet(2, 1, 1, '{0, 0, 0, 0});
  next_id = id_b;
  b = new_packet(2, 1, 1, '{0, 0, 0, 0});
  b.desc.deadline = deadline_b;
  push_packet(a);
  push_packet(b);
  k = chan_tlast_cycles.size();
  queue_chan(a, full_rate());
  queue_chan(b, full_rate());
  wait_chan_last(k + 1, t);
  wait_until_cycle(qr_ready_cycle(b, t));
endtask

// A start beat that still waits after this many cycles waits for good here,
// and the test stops at once rather than at the watchdog.
localparam int unsigned CLAIM_LIMIT = 600;

task automatic claim_fault(input bb_packet p);
  $fatal(1, "FAIL %s: the start beat of %02h took no bank within %0d cycles", test_name, p.id(),
         CLAIM_LIMIT);
endtask

// a packet's channel back to back, its start beat transferred at edge start
task automatic send_chan_at(input bb_packet p, input longint start, output int first);
  longint limit;
  first = chan_transfers.size();
  require(cyc + 2 < start, $sformatf("channel of %02h planned for %0d, already at %0d", p.id(),
                                     start, cyc));
  queue_chan(p, full_rate());
  u_chan_src.pending[u_chan_src.pending.size()-p.chan_total()].at_cycle = start;
  limit = start + CLAIM_LIMIT;
  do @(negedge clk); while (chan_transfers.size() < first + int'(p.chan_total()) && cyc < limit);
  if (chan_transfers.size() < first + int'(p.chan_total())) claim_fault(p);
endtask

// the channel TLAST of p, the k-th since reset, at the port
task automatic chan_last_of(input bb_packet p, input int k, output longint cycle);
  longint limit;
  limit = cyc + CLAIM_LIMIT;
  do @(negedge clk); while (chan_tlast_cycles.size() <= k && cyc < limit);
  if (chan_tlast_cycles.size() <= k) claim_fault(p);
  cycle = chan_tlast_cycles[k];
endtask

// Beats 0 and 1 pass the port at start and start + 1 and fill the slice.
// Beat 2 passes in the cycle after the start beat claims its bank.
task automatic expect_claim(input string what, input int first, input longint start,
                            input longint claim);
  $display("figures: %s: first three channel beats at %0d, %0d, %0d, claim planned at edge %0d",
           what, chan_transfers[first], chan_transfers[first+1], chan_transfers[first+2], claim);
  require(chan_transfers[first] == start && chan_transfers[first+1] == start + 1, $sformatf(
          "%s: start beat and beat 1 passed the port at %0d and %0d, planned %0d and %0d", what,
          chan_transfers[first], chan_transfers[first+1], start, start + 1));
  require(chan_transfers[first+2] == claim + 1, $sformatf(
          "%s: beat 2 passed the port at %0d, so the bank was claimed at %0d, expected %0d", what,
          chan_transfers[first+2], chan_transfers[first+2] - 1, claim));
endtask

// push the staged descriptor d with the access cycle ending at edge push_edge
task automatic push_staged_at(input bb_desc_t d, input longint push_edge, output bit accepted);
  int n;
  n = push_results.size();
  wait_until_cycle(push_edge - 2);
  apb_write(REG_DESC_PUSH, 32'h1);
  require(apb_setup_cycle + 1 == push_edge, $sformatf(
          "push of %02h: access cycle ended at %0d, planned %0d", d.pkt_id, apb_setup_cycle + 1,
          push_edge));
  accepted = push_results.size() > n && push_results[n] != 0;
endtask

// stage a descriptor and push it with its access cycle ending at edge push_edge
task automatic push_at(input bb_desc_t d, input longint push_edge, output bit accepted);
  apb_write(REG_DESC_ID, 32'(d.pkt_id));
  apb_write(REG_DESC_NSC, 32'(d.n_sc));
  apb_write(REG_DESC_NSYM, 32'(d.n_sym));
  apb_write(REG_DESC_STREAMS, streams_word(d));
  apb_write(REG_DESC_G, g_word(d));
  apb_write(REG_DESC_DL_LO, d.deadline[31:0]);
  apb_write(REG_DESC_DL_HI, d.deadline[63:32]);
  if (staged.n_rx != d.n_rx || staged.qr_mmse != d.qr_mmse) apb_write(REG_DESC_NRX, nrx_word(d));
  push_staged_at(d, push_edge, accepted);
endtask

function automatic logic [31:0] last_event_of(input int code, input int unsigned id);
  return {16'h0, 8'(id), 8'(code)};
endfunction

// the vectors of one packet, the first transferred at edge start, then the output drained
task automatic send_data_at(input bb_packet p, input longint start);
  queue_symbols(p, 0, p.n_sym, full_rate(), start);
  drain();
endtask

// The packet after N, pushed once the queue is empty and detected
task automatic run_after(input string what, input int unsigned id);
  bb_packet m;
  longint t;
  int k;
  wait_cycles(300);
  next_id = id;
  m = new_packet(2, 1, 1, '{0, 0, 0, 0});
  push_packet(m);
  k = chan_tlast_cycles.size();
  queue_chan(m, full_rate());
  wait_chan_last(k, t);
  send_data_at(m, t + 266);
  require(sb.ready_of(m.id()) == 2 && sb.not_ready_of(m.id()) == 0,
          $sformatf("%s: M not detected", what));
endtask

// 40. A and B hold both banks, READY, and their data never comes. N's start
// beat waits from edge t: B's channel is given up at t (irq in t + 3), its
// bank is FREE at t + 2 and N claims it at t + 3. N's opening vector skips
// A and B, N is detected, and so is the packet M that follows. With a hold
// of 40,000 cycles (bank_give_up_long) A has been READY for longer than the
// 15-bit age counter runs, and is still overdue.
task automatic test_bank_give_up(input int unsigned hold = 300);
  bb_packet a;
  bb_packet b;
  bb_packet n;
  longint start;
  longint t;
  int first;
  hold_both_banks(8'hE0, 8'hE1, a, b);
  wait_cycles(hold);
  next_id = 8'hEF;
  n = new_packet(3, 1, 2, '{0, 0, 0, 0});
  push_packet(n);
  irq_for(BB_EV_PACKET_SKIPPED);

  start = cyc + 20;
  t     = start + 1;
  send_chan_at(n, start, first);
  expect_claim("give-up", first, start, t + 3);
  expect_irq_edge("PACKET_SKIPPED of B's channel", BB_EV_PACKET_SKIPPED, t + 1);
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, b.id()),
            "give-up: LAST_EVENT names B");
  apb_check(REG_QUEUE_STATUS, 32'd3, "give-up: B stays queued");

  // B left when N's opening vector finished it, so A's skip takes effect last
  send_data_at(n, chan_transfers[$] + 266);
  require(sb.ready_of(n.id()) == 3 && sb.not_ready_of(n.id()) == 0, "give-up: N not detected");
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, a.id()),
            "give-up: LAST_EVENT names A after N's opening vector");
  apb_check(REG_QUEUE_STATUS, 32'd0, "give-up: queue empty after N");

  run_after("give-up", 8'hEE);
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  expect_event(BB_EV_NOT_READY, 0);
  expect_event(BB_EV_QUEUE_OVERFLOW, 0);
  expect_event(BB_EV_FRAMING_DROP, 0);
endtask

// 41. In the reduced build's queue of two, the push of N evicts B, the later
// holder: PACKET_SKIPPED, no QUEUE_OVERFLOW, and B's bank FREE at the second
// edge after the push. N's start beat, at the input from that edge, claims
// it at the next one.
task automatic test_bank_give_up_reduced();
  bb_packet a;
  bb_packet b;
  bb_packet n;
  bit accepted;
  longint push_edge;
  int first;
  hold_both_banks(8'hE0, 8'hE1, a, b);
  wait_cycles(300);
  next_id = 8'hEF;
  n = new_packet(3, 1, 2, '{0, 0, 0, 0});
  irq_for(BB_EV_PACKET_SKIPPED);

  push_edge = cyc + 60;
  fork
    begin
      push_at(n.desc, push_edge, accepted);
      require(accepted, "reduced give-up: the model refused the push of N");
      expect_event(BB_EV_QUEUE_OVERFLOW, 0);
    end
    send_chan_at(n, push_edge + 1, first);
  join
  expect_claim("reduced give-up", first, push_edge + 1, push_edge + 3);
  expect_irq_edge("PACKET_SKIPPED of the evicted B", BB_EV_PACKET_SKIPPED, push_edge + 1);
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, b.id()),
            "reduced give-up: LAST_EVENT names B");
  apb_check(REG_QUEUE_STATUS, 32'd2, "reduced give-up: A and N queued");

  send_data_at(n, chan_transfers[$] + 266);
  require(sb.ready_of(n.id()) == 3 && sb.not_ready_of(n.id()) == 0,
          "reduced give-up: N not detected");
  expect_event(BB_EV_PACKET_SKIPPED, 2);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, a.id()),
            "reduced give-up: LAST_EVENT names A after N's opening vector");
  apb_check(REG_QUEUE_STATUS, 32'd0, "reduced give-up: queue empty after N");

  run_after("reduced give-up", 8'hEE);
  expect_event(BB_EV_PACKET_SKIPPED, 2);
  expect_event(BB_EV_NOT_READY, 0);
  expect_event(BB_EV_QUEUE_OVERFLOW, 0);
  expect_event(BB_EV_FRAMING_DROP, 0);
endtask

// 42. N's channel takes B's bank, and the earlier holder A keeps its own:
// A's data then comes and is detected. B's data comes too and is not
// ready, and N is detected.
task automatic test_bank_give_up_keep();
  bb_packet a;
  bb_packet b;
  bb_packet n;
  longint t;
  int k;
  hold_both_banks(8'hE0, 8'hE1, a, b);
  wait_cycles(300);
  next_id = 8'hEF;
  n = new_packet(3, 1, 2, '{0, 0, 0, 0});
  push_packet(n);
  k = chan_tlast_cycles.size();
  queue_chan(n, full_rate());
  chan_last_of(n, k, t);
  wait_cycles(10);
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  apb_check(REG_QUEUE_STATUS, 32'd3, "keep: A, B and N queued");

  send_data_at(a, -1);
  require(sb.ready_of(a.id()) == 2 && sb.not_ready_of(a.id()) == 0, "keep: A not detected");
  apb_check(REG_QUEUE_STATUS, 32'd2, "keep: A left after its data");
  send_data_at(b, -1);
  require(sb.not_ready_of(b.id()) == 2, "keep: B's vectors not all not ready");
  expect_event(BB_EV_NOT_READY, 2);
  apb_check(REG_QUEUE_STATUS, 32'd1, "keep: B left after its data");

  send_data_at(n, qr_ready_cycle(n, t) + 60);
  require(sb.ready_of(n.id()) == 3 && sb.not_ready_of(n.id()) == 0, "keep: N not detected");
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_NOT_READY, b.id()),
            "keep: LAST_EVENT names B's NOT_READY");
  apb_check(REG_QUEUE_STATUS, 32'd0, "keep: queue empty at the end");
endtask

// 43. A's data is open and long, so C's start beat waits for A's bank and
// no channel is given up. C's deadline passes while it waits, which does
// not make C stale: a push into the full queue is refused. D's deadline
// passes with no channel start, and the next push evicts D. A's last symbol
// frees its bank, and C is detected late. E, the pushed packet, is detected.
task automatic test_bank_wait_open();
  bb_packet a;
  bb_packet b;
  bb_packet c;
  bb_packet d;
  bb_packet e;
  bit accepted;
  longint t;
  longint c_deadline;
  longint d_deadline;
  int k;
  next_id = 8'hE0;
  a = new_packet(4, 2, 1, '{0, 0, 0, 0});
  b = new_packet(2, 1, 1, '{0, 0, 0, 0});
  c = new_packet(2, 1, 1, '{0, 0, 0, 0});
  d = new_packet(2, 1, 1, '{0, 0, 0, 0});
  e = new_packet(2, 1, 1, '{0, 0, 0, 0});
  push_packet(a);
  push_packet(b);
  k = chan_tlast_cycles.size();
  queue_chan(a, full_rate());
  queue_chan(b, full_rate());
  wait_chan_last(k + 1, t);
  queue_symbols(a, 0, 1, full_rate(), qr_ready_cycle(b, t));
  join_quiet();

  // C waits behind the open A, D never comes
  c_deadline = cyc + 150;
  d_deadline = cyc + 400;
  c.desc.deadline = 64'(sb.stamp_of(c_deadline));
  d.desc.deadline = 64'(sb.stamp_of(d_deadline));
  push_packet(c);
  push_packet(d);
  queue_chan(c, full_rate());
  wait_until_cycle(c_deadline + 10);
  require(u_chan_src.idle() && sb.ready_of(a.id()) == 4,
          "wait open: C's channel not in its slice or A's first symbol not out");
  expect_event(BB_EV_PACKET_SKIPPED, 0);
  expect_count(BB_EV_DEADLINE_MISS, 1);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_DEADLINE_MISS, c.id()),
            "wait open: LAST_EVENT names C's miss");

  push_desc(e.desc, accepted);
  require(!accepted, "wait open: the model took a push while C's start beat waits");
  wait_cycles(4);
  expect_event(BB_EV_QUEUE_OVERFLOW, 1);
  apb_check(REG_QUEUE_STATUS, 32'd4, "wait open: full queue after the refused push");

  wait_until_cycle(d_deadline + 10);
  expect_count(BB_EV_DEADLINE_MISS, 2);
  push_desc(e.desc, accepted);
  require(accepted, "wait open: the model refused the push that evicts D");
  wait_cycles(4);
  expect_event(BB_EV_QUEUE_OVERFLOW, 1);
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, d.id()),
            "wait open: LAST_EVENT names the evicted D");
  apb_check(REG_QUEUE_STATUS, 32'd4, "wait open: full queue after the eviction");

  // A's last symbol, then B and C, then E
  queue_symbols(a, 1, 1, full_rate());
  join_quiet();
  t = cyc;
  send_data_at(b, -1);
  send_data_at(c, t + 300);
  k = chan_tlast_cycles.size();
  queue_chan(e, full_rate());
  wait_chan_last(k, t);
  send_data_at(e, qr_ready_cycle(e, t));
  require(sb.ready_of(a.id()) == 8 && sb.ready_of(b.id()) == 2 && sb.ready_of(c.id()) == 2 &&
              sb.ready_of(e.id()) == 2 && sb.not_ready_out == 0,
          "wait open: A, B, C and E not all detected");
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  expect_event(BB_EV_QUEUE_OVERFLOW, 1);
  expect_count(BB_EV_DEADLINE_MISS, 2);
  apb_check(REG_QUEUE_STATUS, 32'd0, "wait open: queue empty at the end");
endtask

// 44. A and B hold both banks, READY, and their data has not come. The
// start beat of C (deadline 120 cycles after its push) waits until A is
// overdue and then takes B's bank. C's deadline passes while it waits,
// which does not make C stale, and E's push evicts B, whose channel was
// given up. A's data is detected and B's is framed as never pushed. D
// claims A's bank, and E's start beat waits while D's bank fills. Once it
// is READY, C is overdue and E takes D's bank. C is detected, D is not
// ready, and so is E, whose data comes 246 cycles after its channel passed
// the port, before its own QR can be done.
task automatic test_bank_give_up_deadline();
  bb_packet a;
  bb_packet b;
  bb_packet c;
  bb_packet d;
  bb_packet e;
  bit accepted;
  longint start;
  longint deadline;
  longint t;
  int k;
  hold_both_banks(8'hE4, 8'hE5, a, b);
  next_id = 8'hE6;
  c = new_packet(3, 1, 2, '{0, 0, 0, 0});
  d = new_packet(2, 1, 1, '{0, 0, 0, 0});
  e = new_packet(2, 1, 1, '{0, 0, 0, 0});
  deadline = cyc + 120;
  c.desc.deadline = 64'(sb.stamp_of(deadline));
  push_packet(c);
  push_packet(d);
  k = chan_tlast_cycles.size();
  queue_chan(c, full_rate());
  chan_last_of(c, k, t);
  wait_until_cycle(deadline + 10);
  expect_count(BB_EV_DEADLINE_MISS, 1);
  expect_event(BB_EV_PACKET_SKIPPED, 1);

  push_desc(e.desc, accepted);
  require(accepted, "give-up deadline: the model refused the push of E");
  wait_cycles(4);
  expect_event(BB_EV_QUEUE_OVERFLOW, 0);
  expect_event(BB_EV_PACKET_SKIPPED, 2);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, b.id()),
            "give-up deadline: LAST_EVENT names the evicted B");
  apb_check(REG_QUEUE_STATUS, 32'd4, "give-up deadline: A, C, D and E queued");

  send_data_at(a, -1);
  send_data_at(b, -1);
  expect_event(BB_EV_FRAMING_DROP, 2);
  wait_cycles(20);
  k = chan_tlast_cycles.size();
  queue_chan(d, full_rate());
  queue_chan(e, full_rate());
  chan_last_of(e, k + 1, t);
  wait_cycles(10);
  expect_event(BB_EV_PACKET_SKIPPED, 2);

  // D's bank is READY by t + 2 N_sc + 200, and C is overdue long before
  start = t + 246;
  wait_until_cycle(t + 2 * longint'(d.n_sc) + 210);
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, d.id()),
            "give-up deadline: LAST_EVENT names D, whose channel E took");

  queue_symbols(c, 0, 1, full_rate(), start);
  queue_symbols(d, 0, 1, full_rate());
  queue_symbols(e, 0, 1, full_rate());
  drain();
  require(sb.ready_of(a.id()) == 2 && sb.not_ready_of(a.id()) == 0, "give-up deadline: A not detected");
  require(sb.ready_of(c.id()) == 3 && sb.not_ready_of(c.id()) == 0, "give-up deadline: C not detected");
  require(sb.not_ready_of(d.id()) == 2, "give-up deadline: D's vectors not all not ready");
  require(sb.not_ready_of(e.id()) == 2, "give-up deadline: E's vectors not all not ready");
  expect_event(BB_EV_NOT_READY, 4);
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  expect_count(BB_EV_DEADLINE_MISS, 1);

  // E leaves once its bank has been READY for a cycle
  wait_until_cycle(qr_ready_cycle(e, t) + 2 * longint'(d.n_sc) + 220);
  apb_check(REG_QUEUE_STATUS, 32'd0, "give-up deadline: queue empty at the end");
endtask

// 45. B's deadline against its give-up. In the first run B's bank is READY
// at B's deadline and B is given up later. In the second B is given up first
// and its deadline passes while it is still queued. B raises no DEADLINE_MISS
// in either run. N, whose start beat takes B's bank, misses its own deadline,
// so the counter must show exactly one miss and irq must rise for N's.
task automatic give_up_miss_run(input bit given_up_first, input int unsigned id);
  bb_packet a;
  bb_packet b;
  bb_packet n;
  longint base;
  longint b_deadline;
  longint n_deadline;
  longint start;
  longint t;
  int first;
  string what;
  what       = given_up_first ? "deadline after give-up" : "deadline before give-up";
  base       = cyc;
  start      = base + 640;
  t          = start + 1;
  b_deadline = given_up_first ? base + 700 : base + 400;
  n_deadline = given_up_first ? b_deadline : t + 40;
  hold_both_banks(id, id + 1, a, b, 64'(sb.stamp_of(b_deadline)));
  require(cyc + 10 < b_deadline && cyc + 300 < start, $sformatf(
          "%s: B READY by %0d, planned before its deadline %0d and 300 cycles before %0d", what,
          cyc, b_deadline, start));
  next_id = id + 2;
  n = new_packet(3, 1, 2, '{0, 0, 0, 0});
  n.desc.deadline = 64'(sb.stamp_of(n_deadline));
  push_packet(n);
  irq_for(BB_EV_DEADLINE_MISS);

  if (!given_up_first) begin
    wait_until_cycle(b_deadline + 10);
    expect_count(BB_EV_DEADLINE_MISS, 0);
  end
  send_chan_at(n, start, first);
  expect_claim(what, first, start, t + 3);
  expect_irq_edge({what, ": DEADLINE_MISS of N"}, BB_EV_DEADLINE_MISS, n_deadline + 2);
  expect_count(BB_EV_DEADLINE_MISS, 1);
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_DEADLINE_MISS, n.id()),
            {what, ": LAST_EVENT names N's miss"});
  apb_check(REG_QUEUE_STATUS, 32'd3, {what, ": A, B and N queued"});

  // N's opening vector skips A and B
  send_data_at(n, chan_transfers[$] + 266);
  require(sb.ready_of(n.id()) == 3 && sb.not_ready_of(n.id()) == 0, {what, ": N not detected"});
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  expect_count(BB_EV_DEADLINE_MISS, 1);
  apb_check(REG_QUEUE_STATUS, 32'd0, {what, ": queue empty after N"});
endtask

task automatic test_bank_give_up_no_miss();
  give_up_miss_run(1'b0, 8'hE0);
  restart();
  give_up_miss_run(1'b1, 8'hE4);
endtask

// 46. A and B hold both banks, READY, A overdue, and N's start beat comes
// while the enable is low. Nothing is given up while it is low. The write
// that sets it takes effect at edge w, so the beat first waits for a bank
// with the enable high at w + 1: B is given up there and N claims its bank
// at w + 4.
task automatic test_bank_give_up_enable();
  bb_packet a;
  bb_packet b;
  bb_packet n;
  longint start;
  longint t;
  int first;
  hold_both_banks(8'hE0, 8'hE1, a, b);
  wait_cycles(300);
  next_id = 8'hEF;
  n = new_packet(3, 1, 2, '{0, 0, 0, 0});
  push_packet(n);
  irq_for(BB_EV_PACKET_SKIPPED);
  apb_write(REG_CTRL, 32'h0);

  start = cyc + 20;
  fork
    send_chan_at(n, start, first);
    begin
      wait_until_cycle(start + 100);
      expect_event(BB_EV_PACKET_SKIPPED, 0);
      apb_check(REG_QUEUE_STATUS, 32'd3, "enable: A, B and N queued while the enable is low");
      apb_write(REG_CTRL, 32'h1);
      t = apb_setup_cycle + 2;
    end
  join
  expect_claim("enable", first, start, t + 3);
  expect_irq_edge("PACKET_SKIPPED of B's channel", BB_EV_PACKET_SKIPPED, t + 1);
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, b.id()),
            "enable: LAST_EVENT names B");
  apb_check(REG_QUEUE_STATUS, 32'd3, "enable: B stays queued");

  send_data_at(n, chan_transfers[$] + 266);
  require(sb.ready_of(n.id()) == 3 && sb.not_ready_of(n.id()) == 0, "enable: N not detected");
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, a.id()),
            "enable: LAST_EVENT names A after N's opening vector");
  apb_check(REG_QUEUE_STATUS, 32'd0, "enable: queue empty after N");

  run_after("enable", 8'hEE);
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  expect_event(BB_EV_NOT_READY, 0);
  expect_event(BB_EV_FRAMING_DROP, 0);
endtask

// 47. N (4x3, one subcarrier, one symbol) waits for a bank and gives up B at
// edge t. N's only vector, transferred at t, is joined at t + 1 and skips A
// and B, so N's data is finished before the claim. N's start beat must leave
// the slice at t + 2 with CHANNEL_DROP and claim nothing, so two packets that
// follow each claim a bank at once.
task automatic test_bank_give_up_drop();
  bb_packet a;
  bb_packet b;
  bb_packet n;
  bb_packet m[2];
  logic [31:0] last_event;
  longint start;
  longint t;
  longint last_beat;
  int first;
  hold_both_banks(8'hE0, 8'hE1, a, b);
  wait_cycles(300);
  next_id = 8'hEF;
  n = new_packet(1, 1, 3, '{0, 0, 0, 0});
  push_packet(n);
  irq_for(BB_EV_CHANNEL_DROP);

  start = cyc + 20;
  t     = start + 1;
  send_vector(n, 0, 0, 1'b0, 1'b1, t);
  fork
    send_chan_at(n, start, first);
    read_at(t + 3, REG_LAST_EVENT, last_event);
  join
  $display("figures: drop: N's channel beats at %0d, %0d, %0d, its vector joined at %0d",
           chan_transfers[first], chan_transfers[first+1], chan_transfers[first+2],
           vector_join_cycle);
  require(vector_join_cycle == t + 1, $sformatf("drop: N's vector joined at %0d, planned %0d",
                                                vector_join_cycle, t + 1));
  require(chan_transfers[first] == start && chan_transfers[first+1] == start + 1 &&
              chan_transfers[first+2] == t + 3, $sformatf(
          "drop: N's beats passed the port at %0d, %0d and %0d, expected %0d, %0d and %0d",
          chan_transfers[first], chan_transfers[first+1], chan_transfers[first+2], start,
          start + 1, t + 3));

  // at t + 2 the drop and a skip take effect, and LAST_EVENT takes the lower code
  require(last_event == last_event_of(BB_EV_CHANNEL_DROP, n.id()), $sformatf(
          "drop: LAST_EVENT %h in the read set up in t + 3, expected N's CHANNEL_DROP",
          last_event));
  expect_irq_edge("CHANNEL_DROP of N", BB_EV_CHANNEL_DROP, t + 2);
  expect_event(BB_EV_CHANNEL_DROP, 1);
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  expect_event(BB_EV_NOT_READY, 1);
  expect_event(BB_EV_FRAMING_DROP, 0);
  apb_check(REG_QUEUE_STATUS, 32'd0, "drop: queue empty after N");

  // M0 and M1 take both banks at once
  next_id = 8'hEC;
  foreach (m[i]) begin
    m[i] = new_packet(3, 1, 2, '{0, 0, 0, 0});
    push_packet(m[i]);
  end
  foreach (m[i]) begin
    start = cyc + 20;
    send_chan_at(m[i], start, first);
    expect_claim($sformatf("drop: M%0d", i), first, start, start + 1);
  end
  last_beat = chan_transfers[$];
  queue_symbols(m[0], 0, 1, full_rate(), qr_ready_cycle(m[1], last_beat));
  queue_symbols(m[1], 0, 1, full_rate());
  drain();
  require(sb.not_ready_of(n.id()) == 1, "drop: N's vector not flagged not ready");
  foreach (m[i])
    require(sb.ready_of(m[i].id()) == 3 && sb.not_ready_of(m[i].id()) == 0,
            $sformatf("drop: M%0d not detected", i));
  expect_event(BB_EV_CHANNEL_DROP, 1);
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  expect_event(BB_EV_NOT_READY, 1);
  apb_check(REG_QUEUE_STATUS, 32'd0, "drop: queue empty at the end");
endtask

// 48. A full queue of A, B, N and X. N's start beat gives up B at edge t, and
// B's bank is FREE at t + 2, from when B is stale. With refused_first, a push
// of P at t + 1 finds nothing stale and overflows at the edge where B's
// give-up takes effect, and the next push, at t + 7, evicts B. Otherwise the
// push at t + 2 evicts B. Either way B has two PACKET_SKIPPED, N still claims
// at t + 3, and N, X and P are detected.
task automatic give_up_stale_run(input bit refused_first, input int unsigned id);
  bb_packet a;
  bb_packet b;
  bb_packet n;
  bb_packet x;
  bb_packet p;
  logic [31:0] value;
  bit accepted;
  longint start;
  longint t;
  longint push_edge;
  longint last_beat;
  int first;
  int k;
  string what;
  what = refused_first ? "push at t + 1" : "push at t + 2";
  hold_both_banks(id, id + 1, a, b);
  wait_cycles(300);
  next_id = id + 2;
  n = new_packet(3, 1, 2, '{0, 0, 0, 0});
  x = new_packet(2, 1, 1, '{0, 0, 0, 0});
  p = new_packet(2, 1, 1, '{0, 0, 0, 0});
  push_packet(n);
  push_packet(x);
  apb_check(REG_QUEUE_STATUS, 32'd4, {what, ": A, B, N and X queued"});

  start     = cyc + 60;
  t         = start + 1;
  push_edge = refused_first ? t + 1 : t + 2;
  fork
    send_chan_at(n, start, first);
    begin
      push_at(p.desc, push_edge, accepted);
      if (refused_first) begin
        require(!accepted, {what, ": the model took the push while B's bank is held"});
        read_at(t + 3, REG_LAST_EVENT, value);
        require(value == last_event_of(BB_EV_QUEUE_OVERFLOW, p.id()), $sformatf(
                "%s: LAST_EVENT %h in the read set up in t + 3, expected P's QUEUE_OVERFLOW",
                what, value));
        push_edge = t + 7;
        push_staged_at(p.desc, push_edge, accepted);
      end
      require(accepted, {what, ": the model refused the push that evicts B"});
      read_at(push_edge + 2, REG_COUNT0 + 12'(4 * BB_EV_PACKET_SKIPPED), value);
      require(value == 32'd2, $sformatf(
              "%s: PACKET_SKIPPED %0d in the read set up two cycles after the eviction, expected 2",
              what, value));
    end
  join
  expect_claim(what, first, start, t + 3);
  expect_event(BB_EV_QUEUE_OVERFLOW, refused_first);
  expect_event(BB_EV_PACKET_SKIPPED, 2);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, b.id()),
            {what, ": LAST_EVENT names the evicted B"});
  apb_check(REG_QUEUE_STATUS, 32'd4, {what, ": A, N, X and P queued"});

  // N's opening vector skips A, then X and P claim the two banks
  send_data_at(n, chan_transfers[$] + 266);
  require(sb.ready_of(n.id()) == 3 && sb.not_ready_of(n.id()) == 0, {what, ": N not detected"});
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  apb_check(REG_QUEUE_STATUS, 32'd2, {what, ": X and P queued"});
  k = chan_tlast_cycles.size();
  queue_chan(x, full_rate());
  queue_chan(p, full_rate());
  wait_chan_last(k + 1, last_beat);
  queue_symbols(x, 0, 1, full_rate(), qr_ready_cycle(p, last_beat));
  queue_symbols(p, 0, 1, full_rate());
  drain();
  require(sb.ready_of(x.id()) == 2 && sb.ready_of(p.id()) == 2 && sb.not_ready_out == 0,
          {what, ": X and P not detected"});
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  expect_event(BB_EV_QUEUE_OVERFLOW, refused_first);
  expect_event(BB_EV_FRAMING_DROP, 0);
  apb_check(REG_QUEUE_STATUS, 32'd0, {what, ": queue empty at the end"});
endtask

task automatic test_bank_give_up_stale();
  give_up_stale_run(1'b1, 8'hE0);
  restart();
  give_up_stale_run(1'b0, 8'hE8);
endtask

task automatic run_give_up_test(input string name);
  case (name)
    "bank_give_up": fork test_bank_give_up(); join
    "bank_give_up_long": fork test_bank_give_up(40000); join
    "bank_give_up_reduced": fork test_bank_give_up_reduced(); join
    "bank_give_up_keep": fork test_bank_give_up_keep(); join
    "bank_wait_open": fork test_bank_wait_open(); join
    "bank_give_up_deadline": fork test_bank_give_up_deadline(); join
    "bank_give_up_no_miss": fork test_bank_give_up_no_miss(); join
    "bank_give_up_enable": fork test_bank_give_up_enable(); join
    "bank_give_up_drop": fork test_bank_give_up_drop(); join
    "bank_give_up_stale": fork test_bank_give_up_stale(); join
    default: $fatal(1, "FAIL: unknown test %s", name);
  endcase
endtask
