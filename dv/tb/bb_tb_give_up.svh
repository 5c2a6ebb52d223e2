// Banks taken from packets whose data has not come, included in the testbench module

// every channel transfer, by cycle
longint chan_transfers[$];

always @(negedge clk) if (!in_reset && chan_tvalid && chan_tready) chan_transfers.push_back(cyc);

// cycles in which the channel TREADY fell and rose
longint chan_ready_falls[$];
longint chan_ready_rises[$];
logic   chan_ready_last;

always @(negedge clk) begin
  if (in_reset) begin
    chan_ready_last = 1'b0;
  end else begin
    if (chan_tready !== chan_ready_last) begin
      if (chan_tready === 1'b1) chan_ready_rises.push_back(cyc);
      else chan_ready_falls.push_back(cyc);
    end
    chan_ready_last = chan_tready;
  end
end

// Two 4x1 QPSK packets of two subcarriers claim both banks. Returns once
// both are READY.
task automatic hold_both_banks(input int unsigned id_a, input int unsigned id_b,
                               output bb_packet a, output bb_packet b,
                               input logic [63:0] deadline = '1);
  longint t;
  int k;
  next_id = id_a;
  a = new_packet(2, 1, 1, '{0, 0, 0, 0});
  next_id = id_b;
  b = new_packet(2, 1, 1, '{0, 0, 0, 0});
  a.desc.deadline = deadline;
  b.desc.deadline = deadline;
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

// A packet's channel back to back, its start beat transferred at edge start,
// and the channel of behind right after it.
task automatic send_chan_at(input bb_packet p, input longint start, output int first,
                            input bb_packet behind = null);
  longint limit;
  int total;
  first = chan_transfers.size();
  total = int'(p.chan_total()) + (behind == null ? 0 : int'(behind.chan_total()));
  require(cyc + 2 < start, $sformatf("channel of %02h planned for %0d, already at %0d", p.id(),
                                     start, cyc));
  queue_chan(p, full_rate());
  u_chan_src.pending[u_chan_src.pending.size()-p.chan_total()].at_cycle = start;
  if (behind != null) queue_chan(behind, full_rate());
  limit = start + CLAIM_LIMIT;
  do @(negedge clk); while (chan_transfers.size() < first + total && cyc < limit);
  if (chan_transfers.size() < first + total) claim_fault(behind == null ? p : behind);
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

// A start beat that waits in the full slice after the packet's last beat
// passed the port at last_beat. TREADY is low from the next cycle and high
// again in the cycle after the claim, when the start beat leaves.
task automatic expect_claim_by_room(input string what, input longint last_beat,
                                   input longint claim);
  longint fall;
  longint rise;
  wait_until_cycle(claim + 2);
  fall = -1;
  rise = -1;
  foreach (chan_ready_falls[k])
    if (fall < 0 && chan_ready_falls[k] > last_beat) fall = chan_ready_falls[k];
  foreach (chan_ready_rises[k])
    if (rise < 0 && chan_ready_rises[k] > last_beat) rise = chan_ready_rises[k];
  $display("figures: %s: last beat at %0d, channel TREADY low from %0d to %0d, claim planned at edge %0d",
           what, last_beat, fall, rise - 1, claim);
  require(fall == last_beat + 1 && rise == claim + 1, $sformatf(
          "%s: channel TREADY low from %0d and high again from %0d, expected %0d and %0d for the claim at %0d",
          what, fall, rise, last_beat + 1, claim + 1, claim));
endtask

// Every row of p written to the given bank. With ready at 0 or more, the last
// one is written at edge ready - 2, so the bank is READY from cycle ready.
task automatic expect_rows(input string what, input bb_packet p, input int bank,
                           input longint ready = -1);
  longint last;
  int key;
  last = -1;
  for (int unsigned sc = 0; sc < p.n_sc; sc++) begin
    key = row_key(p.id(), sc);
    if (!written_cycle.exists(key)) begin
      fail($sformatf("%s: no row of %02h sc %0d written", what, p.id(), sc));
      return;
    end
    require(int'(written_bank[key]) == bank, $sformatf(
            "%s: row of %02h sc %0d written to bank %0d, expected %0d", what, p.id(), sc,
            written_bank[key], bank));
    if (written_cycle[key] > last) last = written_cycle[key];
  end
  $display("figures: %s: rows of %02h in bank %0d, the last written at %0d", what, p.id(), bank,
           last);
  if (ready >= 0)
    require(last + 2 == ready, $sformatf(
            "%s: last row of %02h written at %0d, so READY from %0d, expected %0d", what, p.id(),
            last, last + 2, ready));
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

// Stage a descriptor and push it with its access cycle ending at edge
// push_edge. With changes_only the staging registers that already hold their
// value are not written, which leaves room for pushes a few cycles apart.
task automatic push_at(input bb_desc_t d, input longint push_edge, output bit accepted,
                       input bit changes_only = 1'b0);
  if (!changes_only || staged.pkt_id != d.pkt_id) apb_write(REG_DESC_ID, 32'(d.pkt_id));
  if (!changes_only || staged.n_sc != d.n_sc) apb_write(REG_DESC_NSC, 32'(d.n_sc));
  if (!changes_only || staged.n_sym != d.n_sym) apb_write(REG_DESC_NSYM, 32'(d.n_sym));
  if (!changes_only || streams_word(staged) != streams_word(d))
    apb_write(REG_DESC_STREAMS, streams_word(d));
  if (!changes_only || g_word(staged) != g_word(d)) apb_write(REG_DESC_G, g_word(d));
  if (!changes_only || staged.deadline[31:0] != d.deadline[31:0])
    apb_write(REG_DESC_DL_LO, d.deadline[31:0]);
  if (!changes_only || staged.deadline[63:32] != d.deadline[63:32])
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
// beat waits from edge t: A is overdue, so A's channel is given up at t (irq
// in t + 3), its bank 0 is FREE at t + 2 and N claims it at t + 3. N's
// opening vector skips A and B, N is detected, and so is the packet M that
// follows. With a hold of 40,000 cycles (bank_give_up_long) A has been READY
// for longer than the 15-bit age counter runs, and is still overdue.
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
  expect_irq_edge("PACKET_SKIPPED of A's channel", BB_EV_PACKET_SKIPPED, t + 1);
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, a.id()),
            "give-up: LAST_EVENT names A");
  apb_check(REG_QUEUE_STATUS, 32'd3, "give-up: A stays queued");

  // A left when N's opening vector finished it, so B's skip takes effect last
  send_data_at(n, chan_transfers[$] + 266);
  require(sb.ready_of(n.id()) == 3 && sb.not_ready_of(n.id()) == 0, "give-up: N not detected");
  expect_rows("give-up: N", n, 0);
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, b.id()),
            "give-up: LAST_EVENT names B after N's opening vector");
  apb_check(REG_QUEUE_STATUS, 32'd0, "give-up: queue empty after N");

  run_after("give-up", 8'hEE);
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  expect_event(BB_EV_NOT_READY, 0);
  expect_event(BB_EV_QUEUE_OVERFLOW, 0);
  expect_event(BB_EV_FRAMING_DROP, 0);
endtask

// 41. In the reduced build's queue of two, the push of N evicts A, the
// earlier holder and overdue: PACKET_SKIPPED, no QUEUE_OVERFLOW, and A's bank
// FREE at the second edge after the push. N's start beat, at the input from
// that edge, claims it at the next one, and N's opening vector skips B.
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
  expect_irq_edge("PACKET_SKIPPED of the evicted A", BB_EV_PACKET_SKIPPED, push_edge + 1);
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, a.id()),
            "reduced give-up: LAST_EVENT names A");
  apb_check(REG_QUEUE_STATUS, 32'd2, "reduced give-up: B and N queued");

  send_data_at(n, chan_transfers[$] + 266);
  require(sb.ready_of(n.id()) == 3 && sb.not_ready_of(n.id()) == 0,
          "reduced give-up: N not detected");
  expect_rows("reduced give-up: N", n, 0);
  expect_event(BB_EV_PACKET_SKIPPED, 2);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, b.id()),
            "reduced give-up: LAST_EVENT names B after N's opening vector");
  apb_check(REG_QUEUE_STATUS, 32'd0, "reduced give-up: queue empty after N");

  run_after("reduced give-up", 8'hEE);
  expect_event(BB_EV_PACKET_SKIPPED, 2);
  expect_event(BB_EV_NOT_READY, 0);
  expect_event(BB_EV_QUEUE_OVERFLOW, 0);
  expect_event(BB_EV_FRAMING_DROP, 0);
endtask

// 42. N's channel takes the bank of A, the earlier holder and overdue, and
// the later holder B keeps its own. A's data then comes and is not ready,
// B's data comes too and is detected, and so is N.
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
  require(sb.not_ready_of(a.id()) == 2, "keep: A's vectors not all not ready");
  expect_event(BB_EV_NOT_READY, 2);
  apb_check(REG_QUEUE_STATUS, 32'd2, "keep: A left after its data");
  send_data_at(b, -1);
  require(sb.ready_of(b.id()) == 2 && sb.not_ready_of(b.id()) == 0, "keep: B not detected");
  apb_check(REG_QUEUE_STATUS, 32'd1, "keep: B left after its data");

  send_data_at(n, qr_ready_cycle(n, t) + 60);
  require(sb.ready_of(n.id()) == 3 && sb.not_ready_of(n.id()) == 0, "keep: N not detected");
  expect_rows("keep: N", n, 0);
  expect_rows("keep: B", b, 1);
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  expect_event(BB_EV_NOT_READY, 2);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_NOT_READY, a.id()),
            "keep: LAST_EVENT names A's NOT_READY");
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
// overdue and then takes A's bank. C's deadline passes while it waits,
// which does not make C stale, and E's push evicts A, whose channel was
// given up. A's data is framed as never pushed and B's is detected. D
// claims B's bank, and E's start beat waits while D's bank fills. Once it
// is READY, C is overdue and E takes C's bank, although C has missed its
// deadline. C is not ready, D is detected, and E is not ready either, its
// data coming 246 cycles after its channel passed the port, before its own
// QR can be done.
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
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, a.id()),
            "give-up deadline: LAST_EVENT names the evicted A");
  apb_check(REG_QUEUE_STATUS, 32'd4, "give-up deadline: B, C, D and E queued");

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
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, c.id()),
            "give-up deadline: LAST_EVENT names C, whose bank E took");

  queue_symbols(c, 0, 1, full_rate(), start);
  queue_symbols(d, 0, 1, full_rate());
  queue_symbols(e, 0, 1, full_rate());
  drain();
  require(sb.ready_of(b.id()) == 2 && sb.not_ready_of(b.id()) == 0, "give-up deadline: B not detected");
  require(sb.not_ready_of(c.id()) == 3, "give-up deadline: C's vectors not all not ready");
  require(sb.ready_of(d.id()) == 2 && sb.not_ready_of(d.id()) == 0, "give-up deadline: D not detected");
  require(sb.not_ready_of(e.id()) == 2, "give-up deadline: E's vectors not all not ready");
  expect_rows("give-up deadline: C", c, 0);
  expect_rows("give-up deadline: D", d, 1);
  expect_event(BB_EV_NOT_READY, 5);
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  expect_count(BB_EV_DEADLINE_MISS, 1);

  // E leaves once its bank has been READY for a cycle
  wait_until_cycle(qr_ready_cycle(e, t) + 2 * longint'(d.n_sc) + 220);
  apb_check(REG_QUEUE_STATUS, 32'd0, "give-up deadline: queue empty at the end");
endtask

// 45. The deadline of A and B against the give-up of A. In the first run
// both banks are READY at the deadline and A is given up later. In the
// second A is given up first and the deadline passes while A is still
// queued. Neither raises DEADLINE_MISS in either run. N, whose start beat
// takes A's bank, misses its own deadline, so the counter must show exactly
// one miss and irq must rise for N's.
task automatic give_up_miss_run(input bit given_up_first, input int unsigned id);
  bb_packet a;
  bb_packet b;
  bb_packet n;
  longint base;
  longint holder_deadline;
  longint n_deadline;
  longint start;
  longint t;
  int first;
  string what;
  what       = given_up_first ? "deadline after give-up" : "deadline before give-up";
  base            = cyc;
  start           = base + 640;
  t               = start + 1;
  holder_deadline = given_up_first ? base + 700 : base + 400;
  n_deadline      = given_up_first ? holder_deadline : t + 40;
  hold_both_banks(id, id + 1, a, b, 64'(sb.stamp_of(holder_deadline)));
  require(cyc + 10 < holder_deadline && cyc + 300 < start, $sformatf(
          "%s: A and B READY by %0d, planned before their deadline %0d and 300 cycles before %0d",
          what, cyc, holder_deadline, start));
  next_id = id + 2;
  n = new_packet(3, 1, 2, '{0, 0, 0, 0});
  n.desc.deadline = 64'(sb.stamp_of(n_deadline));
  push_packet(n);
  irq_for(BB_EV_DEADLINE_MISS);

  if (!given_up_first) begin
    wait_until_cycle(holder_deadline + 10);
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
  expect_rows({what, ": N"}, n, 0);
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
// with the enable high at w + 1: A is given up there and N claims its bank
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
  expect_irq_edge("PACKET_SKIPPED of A's channel", BB_EV_PACKET_SKIPPED, t + 1);
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, a.id()),
            "enable: LAST_EVENT names A");
  apb_check(REG_QUEUE_STATUS, 32'd3, "enable: A stays queued");

  send_data_at(n, chan_transfers[$] + 266);
  require(sb.ready_of(n.id()) == 3 && sb.not_ready_of(n.id()) == 0, "enable: N not detected");
  expect_rows("enable: N", n, 0);
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, b.id()),
            "enable: LAST_EVENT names B after N's opening vector");
  apb_check(REG_QUEUE_STATUS, 32'd0, "enable: queue empty after N");

  run_after("enable", 8'hEE);
  expect_event(BB_EV_PACKET_SKIPPED, 3);
  expect_event(BB_EV_NOT_READY, 0);
  expect_event(BB_EV_FRAMING_DROP, 0);
endtask

// 47. N (4x3, one subcarrier, one symbol) waits for a bank and gives up A at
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

// 48. A full queue of A, B, N and X. N's start beat gives up A at edge t, and
// A's bank is FREE at t + 2, from when A is stale. With refused_first, a push
// of P at t + 1 finds nothing stale and overflows at the edge where A's
// give-up takes effect, and the next push, at t + 7, evicts A. Otherwise the
// push at t + 2 evicts A. Either way A has two PACKET_SKIPPED, N still claims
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
        require(!accepted, {what, ": the model took the push while A's bank is held"});
        read_at(t + 3, REG_LAST_EVENT, value);
        require(value == last_event_of(BB_EV_QUEUE_OVERFLOW, p.id()), $sformatf(
                "%s: LAST_EVENT %h in the read set up in t + 3, expected P's QUEUE_OVERFLOW",
                what, value));
        push_edge = t + 7;
        push_staged_at(p.desc, push_edge, accepted);
      end
      require(accepted, {what, ": the model refused the push that evicts A"});
      read_at(push_edge + 2, REG_COUNT0 + 12'(4 * BB_EV_PACKET_SKIPPED), value);
      require(value == 32'd2, $sformatf(
              "%s: PACKET_SKIPPED %0d in the read set up two cycles after the eviction, expected 2",
              what, value));
    end
  join
  expect_claim(what, first, start, t + 3);
  expect_event(BB_EV_QUEUE_OVERFLOW, refused_first);
  expect_event(BB_EV_PACKET_SKIPPED, 2);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, a.id()),
            {what, ": LAST_EVENT names the evicted A"});
  apb_check(REG_QUEUE_STATUS, 32'd4, {what, ": B, N, X and P queued"});

  // N's opening vector skips B, then X and P claim the two banks
  send_data_at(n, chan_transfers[$] + 266);
  require(sb.ready_of(n.id()) == 3 && sb.not_ready_of(n.id()) == 0, {what, ": N not detected"});
  expect_rows({what, ": N"}, n, 0);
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

// 49. A claims bank 0 at edge 23, READY from cycle 208, and its data never
// comes. B claims bank 1 at 545, READY from 730, and N's start beat waits
// behind it. At 730 A is overdue and B is not, so A's channel is given up
// there and N claims bank 0 at 733. B's vectors, joined at 752 and 753,
// skip A a second time, and B and N are detected.
task automatic test_bank_give_up_on_time();
  bb_packet a;
  bb_packet b;
  bb_packet n;
  logic [31:0] value;
  bit accepted;
  int first;
  int joined;
  next_id = 8'hC0;
  a = new_packet(2, 1, 1, '{0, 0, 0, 0});
  b = new_packet(2, 1, 1, '{0, 0, 0, 0});
  n = new_packet(2, 1, 1, '{0, 0, 0, 0});

  // A's beats wait in the slice for its push
  first = chan_transfers.size();
  queue_chan(a, full_rate());
  push_at(a.desc, 22, accepted);
  require(accepted, "on time: the model refused the push of A");
  expect_claim_by_room("on time: A", chan_transfers[first+1], 23);
  irq_for(BB_EV_PACKET_SKIPPED);

  // B, then N right behind it, whose start beat is B's beat 2
  fork
    begin
      push_at(b.desc, 525, accepted);
      require(accepted, "on time: the model refused the push of B");
      push_at(n.desc, 543, accepted, 1'b1);
      require(accepted, "on time: the model refused the push of N");
    end
    send_chan_at(b, 544, first, n);
  join
  expect_claim("on time: B", first, 544, 545);

  // B's last beat leaves the slice two edges after its first, at 547, so
  // N's last beat passes the port a cycle later
  require(chan_transfers[first+3] == 548, $sformatf(
          "on time: N's last beat passed the port at %0d, planned 548", chan_transfers[first+3]));

  // B's vectors from 751, two cycles after B's bound, N's at N's bound
  joined = vector_join_cycles.size();
  queue_symbols(b, 0, 1, full_rate(), 751);
  queue_symbols(n, 0, 1, full_rate(), 733 + 2 * longint'(n.n_sc) + 200);

  // A given up at 730, N in its bank at 733
  read_at(734, REG_COUNT0 + 12'(4 * BB_EV_PACKET_SKIPPED), value);
  require(value == 32'd1, $sformatf("on time: PACKET_SKIPPED %0d after the give-up, expected 1", value));
  read_at(737, REG_LAST_EVENT, value);
  require(value == last_event_of(BB_EV_PACKET_SKIPPED, a.id()), $sformatf(
          "on time: LAST_EVENT %h after the give-up, expected A's PACKET_SKIPPED", value));
  read_at(740, REG_QUEUE_STATUS, value);
  require(value == 32'd3, $sformatf("on time: QUEUE_STATUS %0d after the give-up, expected 3", value));
  expect_irq_edge("PACKET_SKIPPED of A's channel", BB_EV_PACKET_SKIPPED, 731);
  expect_claim_by_room("on time: N", chan_transfers[first+3], 733);

  drain();
  require(vector_join_cycles.size() >= joined + 4, "on time: not all four vectors joined");
  $display("figures: on time: B's vectors joined at %0d and %0d, N's at %0d and %0d",
           vector_join_cycles[joined], vector_join_cycles[joined+1], vector_join_cycles[joined+2],
           vector_join_cycles[joined+3]);
  require(vector_join_cycles[joined] == 752 && vector_join_cycles[joined+1] == 753, $sformatf(
          "on time: B's vectors joined at %0d and %0d, planned 752 and 753",
          vector_join_cycles[joined], vector_join_cycles[joined+1]));
  expect_rows("on time: A", a, 0, 208);
  expect_rows("on time: B", b, 1, 730);
  expect_rows("on time: N", n, 0);
  require(sb.ready_of(b.id()) == 2 && sb.not_ready_of(b.id()) == 0, "on time: B not detected");
  require(sb.ready_of(n.id()) == 2 && sb.not_ready_of(n.id()) == 0, "on time: N not detected");
  expect_event(BB_EV_PACKET_SKIPPED, 2);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, a.id()),
            "on time: LAST_EVENT names A after B's opening vector");
  expect_event(BB_EV_NOT_READY, 0);
  expect_event(BB_EV_FRAMING_DROP, 0);
  expect_event(BB_EV_QUEUE_OVERFLOW, 0);
  apb_check(REG_QUEUE_STATUS, 32'd0, "on time: queue empty at the end");
endtask

// 50. The reduced build's queue of A and B, A READY from cycle 208 and B
// from 712. The push of N at edge 729 evicts A, which is overdue, and A's
// bank 0 is FREE at 731 and claimed by N's start beat at 732. B's vectors
// come at B's bound, and B and N are detected.
task automatic test_bank_give_up_on_time_reduced();
  bb_packet a;
  bb_packet b;
  bb_packet n;
  logic [31:0] value;
  bit accepted;
  int first;
  int joined;
  next_id = 8'hC4;
  a = new_packet(2, 1, 1, '{0, 0, 0, 0});
  b = new_packet(2, 1, 1, '{0, 0, 0, 0});
  n = new_packet(2, 1, 1, '{0, 0, 0, 0});

  first = chan_transfers.size();
  queue_chan(a, full_rate());
  push_at(a.desc, 22, accepted);
  require(accepted, "on time reduced: the model refused the push of A");
  expect_claim_by_room("on time reduced: A", chan_transfers[first+1], 23);
  irq_for(BB_EV_PACKET_SKIPPED);

  fork
    begin
      push_at(b.desc, 525, accepted);
      require(accepted, "on time reduced: the model refused the push of B");
    end
    send_chan_at(b, 526, first);
  join
  require(chan_transfers[first] == 526 && chan_transfers[first+1] == 527, $sformatf(
          "on time reduced: B's beats passed the port at %0d and %0d, planned 526 and 527",
          chan_transfers[first], chan_transfers[first+1]));
  joined = vector_join_cycles.size();
  queue_symbols(b, 0, 1, full_rate(), qr_ready_cycle(b, chan_transfers[first+1]));

  // N's push evicts A, and N's start beat follows it
  fork
    begin
      push_at(n.desc, 729, accepted, 1'b1);
      require(accepted, "on time reduced: the model refused the push of N");
    end
    send_chan_at(n, 730, first);
  join
  require(chan_transfers[first] == 730 && chan_transfers[first+1] == 731, $sformatf(
          "on time reduced: N's beats passed the port at %0d and %0d, planned 730 and 731",
          chan_transfers[first], chan_transfers[first+1]));
  queue_symbols(n, 0, 1, full_rate(), 732 + 2 * longint'(n.n_sc) + 200);
  read_at(734, REG_QUEUE_STATUS, value);
  require(value == 32'd2, $sformatf("on time reduced: QUEUE_STATUS %0d after the push, expected 2",
                                    value));
  read_at(737, REG_COUNT0 + 12'(4 * BB_EV_PACKET_SKIPPED), value);
  require(value == 32'd1, $sformatf("on time reduced: PACKET_SKIPPED %0d after the push, expected 1",
                                    value));
  read_at(740, REG_LAST_EVENT, value);
  require(value == last_event_of(BB_EV_PACKET_SKIPPED, a.id()), $sformatf(
          "on time reduced: LAST_EVENT %h after the push, expected A's PACKET_SKIPPED", value));
  expect_irq_edge("PACKET_SKIPPED of the evicted A", BB_EV_PACKET_SKIPPED, 730);
  expect_claim_by_room("on time reduced: N", chan_transfers[first+1], 732);

  drain();
  require(vector_join_cycles.size() >= joined + 4, "on time reduced: not all four vectors joined");
  $display("figures: on time reduced: B's vectors joined at %0d and %0d, N's at %0d and %0d",
           vector_join_cycles[joined], vector_join_cycles[joined+1], vector_join_cycles[joined+2],
           vector_join_cycles[joined+3]);
  require(vector_join_cycles[joined] == 732 && vector_join_cycles[joined+1] == 733, $sformatf(
          "on time reduced: B's vectors joined at %0d and %0d, planned 732 and 733",
          vector_join_cycles[joined], vector_join_cycles[joined+1]));
  expect_rows("on time reduced: A", a, 0, 208);
  expect_rows("on time reduced: B", b, 1, 712);
  expect_rows("on time reduced: N", n, 0);
  require(sb.ready_of(b.id()) == 2 && sb.not_ready_of(b.id()) == 0,
          "on time reduced: B not detected");
  require(sb.ready_of(n.id()) == 2 && sb.not_ready_of(n.id()) == 0,
          "on time reduced: N not detected");
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_PACKET_SKIPPED, a.id()),
            "on time reduced: LAST_EVENT names A at the end");
  expect_event(BB_EV_NOT_READY, 0);
  expect_event(BB_EV_FRAMING_DROP, 0);
  expect_event(BB_EV_QUEUE_OVERFLOW, 0);
  apb_check(REG_QUEUE_STATUS, 32'd0, "on time reduced: queue empty at the end");
endtask

// 51. The input of test 49 with A's data late. A's vector 0 passes the port
// at 740 and is not ready. Its vector 1, flagged with no a-priori beat sent,
// waits at the join for W = 256 edges and is joined alone at 998. B's
// vector 0 passes at 751 and waits in the slice behind it. B has been READY
// from 730, so it would be overdue at 990 if its age ran while A's data held
// the input. The start beat of M, pushed with its channel right behind N's,
// waits for a bank all along. B's age counts only the idle cycles 730 to
// 740, so B is reached at 999 and keeps its bank, and M claims B's bank
// after B's data.
task automatic test_bank_give_up_late_ahead();
  bb_packet a;
  bb_packet b;
  bb_packet n;
  bb_packet m;
  logic [31:0] value;
  bit accepted;
  int first;
  int joined;
  longint b_done;
  longint m_claim;
  next_id = 8'hC0;
  a = new_packet(2, 1, 1, '{0, 0, 0, 0});
  b = new_packet(2, 1, 1, '{0, 0, 0, 0});
  n = new_packet(2, 1, 1, '{0, 0, 0, 0});
  m = new_packet(2, 1, 1, '{0, 0, 0, 0});

  first = chan_transfers.size();
  queue_chan(a, full_rate());
  push_at(a.desc, 22, accepted);
  require(accepted, "late ahead: the model refused the push of A");
  expect_claim_by_room("late ahead: A", chan_transfers[first+1], 23);
  irq_for(BB_EV_PACKET_SKIPPED);

  // B, N right behind it, then M
  fork
    begin
      push_at(b.desc, 525, accepted);
      require(accepted, "late ahead: the model refused the push of B");
      push_at(n.desc, 543, accepted, 1'b1);
      require(accepted, "late ahead: the model refused the push of N");
      push_at(m.desc, 560, accepted, 1'b1);
      require(accepted, "late ahead: the model refused the push of M");
    end
    send_chan_at(b, 544, first, n);
  join
  expect_claim("late ahead: B", first, 544, 545);
  require(chan_transfers[first+3] == 548, $sformatf(
          "late ahead: N's last beat passed the port at %0d, planned 548", chan_transfers[first+3]));
  queue_chan(m, full_rate());

  // A's vectors, then B's at B's bound and N's behind them
  joined = vector_join_cycles.size();
  send_vector(a, 0, 0, 1'b0, 1'b0, 740);
  send_vector(a, 0, 1, 1'b1, 1'b1);
  queue_symbols(b, 0, 1, full_rate(), 751);
  queue_symbols(n, 0, 1, full_rate(), 733 + 2 * longint'(n.n_sc) + 200);

  // A given up at 730, N in its bank at 733
  read_at(734, REG_COUNT0 + 12'(4 * BB_EV_PACKET_SKIPPED), value);
  require(value == 32'd1, $sformatf("late ahead: PACKET_SKIPPED %0d after the give-up, expected 1",
                                    value));
  read_at(737, REG_LAST_EVENT, value);
  require(value == last_event_of(BB_EV_PACKET_SKIPPED, a.id()), $sformatf(
          "late ahead: LAST_EVENT %h after the give-up, expected A's PACKET_SKIPPED", value));
  expect_irq_edge("PACKET_SKIPPED of A's channel", BB_EV_PACKET_SKIPPED, 731);
  expect_claim_by_room("late ahead: N", chan_transfers[first+3], 733);
  read_at(750, REG_LAST_EVENT, value);
  require(value == last_event_of(BB_EV_NOT_READY, a.id()), $sformatf(
          "late ahead: LAST_EVENT %h after A's vector 0, expected A's NOT_READY", value));
  read_at(754, REG_QUEUE_STATUS, value);
  require(value == 32'd4, $sformatf("late ahead: QUEUE_STATUS %0d while A is open, expected 4",
                                    value));

  // nothing given up at B's old overdue edge
  read_at(995, REG_COUNT0 + 12'(4 * BB_EV_PACKET_SKIPPED), value);
  require(value == 32'd1, $sformatf(
          "late ahead: PACKET_SKIPPED %0d at 995, so B was given up while its data waited", value));

  // the joins, then M's claim four edges after B's bank is done
  do @(negedge clk); while (vector_join_cycles.size() < joined + 4 && cyc < 1100);
  require(vector_join_cycles.size() >= joined + 4, "late ahead: A's and B's vectors not joined");
  $display("figures: late ahead: A's vectors joined at %0d and %0d, B's at %0d and %0d",
           vector_join_cycles[joined], vector_join_cycles[joined+1], vector_join_cycles[joined+2],
           vector_join_cycles[joined+3]);
  require(vector_join_cycles[joined] == 741 && vector_join_cycles[joined+1] == 998 &&
          vector_join_cycles[joined+2] == 999 && vector_join_cycles[joined+3] == 1000, $sformatf(
          "late ahead: A's and B's vectors joined at %0d, %0d, %0d, %0d, planned 741, 998, 999, 1000",
          vector_join_cycles[joined], vector_join_cycles[joined+1], vector_join_cycles[joined+2],
          vector_join_cycles[joined+3]));
  b_done = vector_join_cycles[joined+3];
  m_claim = b_done + 5;
  expect_claim_by_room("late ahead: M", chan_transfers[first+5], m_claim);
  queue_symbols(m, 0, 1, full_rate(), qr_ready_cycle(m, m_claim + 2));

  drain();
  expect_rows("late ahead: A", a, 0, 208);
  expect_rows("late ahead: B", b, 1, 730);
  expect_rows("late ahead: N", n, 0);
  expect_rows("late ahead: M", m, 1);
  require(sb.not_ready_of(a.id()) == 2, "late ahead: A's vectors not all not ready");
  expect_prior_flags(a, 0, 1, 1'b0);
  require(sb.ready_of(b.id()) == 2 && sb.not_ready_of(b.id()) == 0, "late ahead: B not detected");
  require(sb.ready_of(n.id()) == 2 && sb.not_ready_of(n.id()) == 0, "late ahead: N not detected");
  require(sb.ready_of(m.id()) == 2 && sb.not_ready_of(m.id()) == 0, "late ahead: M not detected");
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  expect_event(BB_EV_NOT_READY, 2);
  expect_event(BB_EV_APRIORI_ERROR, 1);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_NOT_READY, a.id()),
            "late ahead: LAST_EVENT names A's NOT_READY at the end");
  expect_event(BB_EV_QUEUE_OVERFLOW, 0);
  expect_event(BB_EV_CHANNEL_DROP, 0);
  expect_event(BB_EV_FRAMING_DROP, 0);
  apb_check(REG_QUEUE_STATUS, 32'd0, "late ahead: queue empty at the end");
endtask

// 52. The input of test 50, where N's push evicts the overdue A at 729. A's
// data then comes after all, 300 vectors back to back from 740, all dropped
// for framing, and B's vectors wait behind them. B has been READY from 712,
// so it would be overdue at 972 if its age ran while the slice held A's
// vectors. The push of P at 1000 must be refused, and B is detected.
task automatic test_bank_give_up_late_ahead_reduced();
  bb_packet a;
  bb_packet b;
  bb_packet n;
  bb_packet p;
  logic [31:0] value;
  bit accepted;
  int first;
  int joined;
  longint late_count;
  next_id = 8'hC4;
  a = new_packet(2, 150, 1, '{0, 0, 0, 0});
  b = new_packet(2, 1, 1, '{0, 0, 0, 0});
  n = new_packet(2, 1, 1, '{0, 0, 0, 0});
  p = new_packet(2, 1, 1, '{0, 0, 0, 0});
  late_count = longint'(a.n_sc) * longint'(a.n_sym);

  first = chan_transfers.size();
  queue_chan(a, full_rate());
  push_at(a.desc, 22, accepted);
  require(accepted, "late ahead reduced: the model refused the push of A");
  expect_claim_by_room("late ahead reduced: A", chan_transfers[first+1], 23);
  irq_for(BB_EV_PACKET_SKIPPED);

  fork
    begin
      push_at(b.desc, 525, accepted);
      require(accepted, "late ahead reduced: the model refused the push of B");
    end
    send_chan_at(b, 526, first);
  join

  // A's long data from 740, B's and N's behind it
  joined = vector_join_cycles.size();
  queue_symbols(a, 0, a.n_sym, full_rate(), 740);
  queue_symbols(b, 0, 1, full_rate());
  queue_symbols(n, 0, 1, full_rate());

  fork
    begin
      push_at(n.desc, 729, accepted, 1'b1);
      require(accepted, "late ahead reduced: the model refused the push of N");
    end
    send_chan_at(n, 730, first);
  join
  read_at(734, REG_QUEUE_STATUS, value);
  require(value == 32'd2, $sformatf(
          "late ahead reduced: QUEUE_STATUS %0d after the push, expected 2", value));
  read_at(737, REG_LAST_EVENT, value);
  require(value == last_event_of(BB_EV_PACKET_SKIPPED, a.id()), $sformatf(
          "late ahead reduced: LAST_EVENT %h after the push, expected A's PACKET_SKIPPED", value));
  expect_irq_edge("PACKET_SKIPPED of the evicted A", BB_EV_PACKET_SKIPPED, 730);
  expect_claim_by_room("late ahead reduced: N", chan_transfers[first+1], 732);

  // P's push at 1000, with A's vectors still in the slice
  irq_for(BB_EV_QUEUE_OVERFLOW);
  push_at(p.desc, 1000, accepted, 1'b1);
  require(!accepted, "late ahead reduced: the model took the push of P");
  read_at(1003, REG_COUNT0 + 12'(4 * BB_EV_QUEUE_OVERFLOW), value);
  require(value == 32'd1, $sformatf("late ahead reduced: QUEUE_OVERFLOW %0d after P's push, expected 1",
                                    value));
  read_at(1006, REG_COUNT0 + 12'(4 * BB_EV_PACKET_SKIPPED), value);
  require(value == 32'd1, $sformatf(
          "late ahead reduced: PACKET_SKIPPED %0d after P's push, so B was evicted", value));
  expect_irq_edge("QUEUE_OVERFLOW of P", BB_EV_QUEUE_OVERFLOW, 1000);
  read_at(1015, REG_QUEUE_STATUS, value);
  require(value == 32'd2, $sformatf(
          "late ahead reduced: QUEUE_STATUS %0d after P's push, expected 2", value));

  drain();
  require(framing_drops == late_count, $sformatf(
          "late ahead reduced: %0d vectors dropped for framing, expected A's %0d", framing_drops,
          late_count));
  require(vector_join_cycles.size() >= joined + 4, "late ahead reduced: B's and N's vectors not joined");
  $display("figures: late ahead reduced: A's vectors dropped up to %0d, B's joined at %0d and %0d",
           framing_drop_cycle, vector_join_cycles[joined], vector_join_cycles[joined+1]);
  require(framing_drop_cycle > 1000, "late ahead reduced: A's vectors did not last past P's push");
  expect_rows("late ahead reduced: A", a, 0, 208);
  expect_rows("late ahead reduced: B", b, 1, 712);
  expect_rows("late ahead reduced: N", n, 0);
  require(sb.ready_of(b.id()) == 2 && sb.not_ready_of(b.id()) == 0,
          "late ahead reduced: B not detected");
  require(sb.ready_of(n.id()) == 2 && sb.not_ready_of(n.id()) == 0,
          "late ahead reduced: N not detected");
  expect_event(BB_EV_PACKET_SKIPPED, 1);
  expect_event(BB_EV_QUEUE_OVERFLOW, 1);
  expect_event(BB_EV_FRAMING_DROP, late_count);
  apb_check(REG_LAST_EVENT, last_event_of(BB_EV_FRAMING_DROP, a.id()),
            "late ahead reduced: LAST_EVENT names A's last dropped vector");
  expect_event(BB_EV_NOT_READY, 0);
  expect_event(BB_EV_CHANNEL_DROP, 0);
  apb_check(REG_QUEUE_STATUS, 32'd0, "late ahead reduced: queue empty at the end");

  run_after("late ahead reduced", 8'hC8);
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
    "bank_give_up_on_time": fork test_bank_give_up_on_time(); join
    "bank_give_up_on_time_reduced": fork test_bank_give_up_on_time_reduced(); join
    "bank_give_up_late_ahead": fork test_bank_give_up_late_ahead(); join
    "bank_give_up_late_ahead_reduced": fork test_bank_give_up_late_ahead_reduced(); join
    default: $fatal(1, "FAIL: unknown test %s", name);
  endcase
endtask
