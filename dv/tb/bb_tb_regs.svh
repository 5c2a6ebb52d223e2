// Register map, events and shadowed settings, included in the testbench module

localparam int REG_COUNT = 14;  // RW registers

// RW registers with their fields and reset values
localparam logic [11:0] RW_ADDR[REG_COUNT] = '{
    REG_CTRL,
    REG_SETTINGS,
    REG_PRIOR_WAIT,
    REG_TIME_LOAD_LO,
    REG_TIME_LOAD_HI,
    REG_DESC_ID,
    REG_DESC_NSC,
    REG_DESC_NSYM,
    REG_DESC_STREAMS,
    REG_DESC_G,
    REG_DESC_DL_LO,
    REG_DESC_DL_HI,
    REG_DESC_NRX,
    REG_IRQ_ENABLE
};
localparam logic [31:0] RW_FIELDS[REG_COUNT] = '{
    32'h0000_0001,
    32'h0007_7FF3,
    32'h0000_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_00FF,
    32'h0000_1FFF,
    32'h0000_FFFF,
    32'h0007_7777,
    32'h0007_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_010F,
    32'h0000_07FF
};
localparam logic [31:0] RW_RESET[REG_COUNT] = '{
    32'h0000_0001,
    SETTINGS_RESET,
    PRIOR_WAIT_RESET,
    32'h0,
    32'h0,
    32'h0,
    32'h0,
    32'h0,
    32'h0,
    32'h0,
    32'h0,
    32'h0,
    32'(BB_NRX_4),
    32'h0
};

function automatic string reg_name(input logic [11:0] addr);
  case (addr)
    REG_ID: return "ID";
    REG_CTRL: return "CTRL";
    REG_SETTINGS: return "SETTINGS";
    REG_PRIOR_WAIT: return "PRIOR_WAIT";
    REG_TIME_LO: return "TIME_LO";
    REG_TIME_HI: return "TIME_HI";
    REG_TIME_LOAD_LO: return "TIME_LOAD_LO";
    REG_TIME_LOAD_HI: return "TIME_LOAD_HI";
    REG_TIME_CMD: return "TIME_CMD";
    REG_DESC_ID: return "DESC_ID";
    REG_DESC_NSC: return "DESC_NSC";
    REG_DESC_NSYM: return "DESC_NSYM";
    REG_DESC_STREAMS: return "DESC_STREAMS";
    REG_DESC_G: return "DESC_G";
    REG_DESC_DL_LO: return "DESC_DEADLINE_LO";
    REG_DESC_DL_HI: return "DESC_DEADLINE_HI";
    REG_DESC_NRX: return "DESC_NRX";
    REG_DESC_PUSH: return "DESC_PUSH";
    REG_QUEUE_STATUS: return "QUEUE_STATUS";
    REG_STATUS: return "STATUS";
    REG_IRQ_ENABLE: return "IRQ_ENABLE";
    REG_LAST_EVENT: return "LAST_EVENT";
    default: return $sformatf("COUNT_%0d", (addr - REG_COUNT0) / 4);
  endcase
endfunction

function automatic logic [31:0] streams_word(input bb_desc_t d);
  return {13'h0, d.mods[3], 1'b0, d.mods[2], 1'b0, d.mods[1], 1'b0, d.mods[0], 1'b0, d.n_streams};
endfunction

// every mapped register but the time base, whose reads move TIME_HI
task automatic read_mapped(ref logic [31:0] values[int]);
  logic [31:0] value;
  values.delete();
  for (int word = 0; word < 1024; word++) begin
    logic [11:0] addr;
    addr = 12'(4 * word);
    if (!mapped(addr) || addr == REG_TIME_LO || addr == REG_TIME_HI) continue;
    apb_read(addr, value);
    values[word] = value;
  end
endtask

// TIME_LO is the setup cycle's time base and TIME_HI its upper half
task automatic check_time_unloaded(input string what);
  logic [31:0] value;
  apb_read(REG_TIME_LO, value);
  require(longint'(value) == apb_setup_cycle, $sformatf(
          "%s: TIME_LO %0d read with its setup in cycle %0d", what, value, apb_setup_cycle));
  apb_check(REG_TIME_HI, 32'h0, {what, ": TIME_HI"});
endtask

// Reset value of every register. TIME_HI is read before any TIME_LO read.
task automatic check_reset_values(input string what);
  logic [31:0] value;
  apb_check(REG_TIME_HI, 32'h0, {what, ": TIME_HI before a TIME_LO read"});
  apb_check(REG_ID, ID_VALUE, {what, ": ID"});
  for (int r = 0; r < REG_COUNT; r++) begin
    apb_read(RW_ADDR[r], value);
    require(value === RW_RESET[r], $sformatf(
            "%s: %s %h, expected %h", what, reg_name(RW_ADDR[r]), value, RW_RESET[r]));
  end
  apb_check(REG_QUEUE_STATUS, 32'h0, {what, ": QUEUE_STATUS"});
  apb_check(REG_STATUS, 32'h0, {what, ": STATUS"});
  for (int n = 0; n < BB_EVENTS; n++) expect_count(n, 0);
  apb_check(REG_LAST_EVENT, 32'h0, {what, ": LAST_EVENT"});
  check_time_unloaded(what);
endtask

// 15. every register through APB: reset values, fields, read-only, write-only and unmapped
task automatic test_registers();
  logic [31:0] value;
  logic [31:0] last_event;
  logic [31:0] saved[int];
  logic [31:0] after[int];
  logic err;
  bb_packet p;
  bb_desc_t bad;
  bit accepted;
  int unmapped;
  int wrong;
  longint t;
  int k;

  // reset values
  check_reset_values("after reset");

  // fields of every RW register: ones, zeros, a pattern and its complement
  foreach (RW_ADDR[r]) begin
    logic [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0, 32'hA5C3_5A3C, 32'h5A3C_A5C3};
    foreach (patterns[n]) begin
      apb_write(RW_ADDR[r], patterns[n]);
      apb_read(RW_ADDR[r], value);
      require(value === (patterns[n] & RW_FIELDS[r]), $sformatf(
              "%s: wrote %h, read %h, expected %h", reg_name(RW_ADDR[r]), patterns[n], value,
              patterns[n] & RW_FIELDS[r]));
    end
    if (RW_ADDR[r] == REG_IRQ_ENABLE)
      require(irq === 1'b0, "irq high with STATUS clear and IRQ_ENABLE written");
  end
  apb_write(REG_CTRL, 32'h1);
  apb_write(REG_SETTINGS, SETTINGS_RESET);
  apb_write(REG_PRIOR_WAIT, PRIOR_WAIT_RESET);
  apb_write(REG_DESC_NRX, 32'(BB_NRX_4));
  apb_write(REG_IRQ_ENABLE, 32'h0);

  // bits 1:0 of PADDR, PSTRB and PPROT change nothing
  apb_write(REG_DESC_G, 32'h0);
  apb_access(1'b1, REG_DESC_G + 12'h3, 32'h1234_5678, value, err, 4'b0001, 3'b111);
  require(err === 1'b0, "write to DESC_G + 3 gave PSLVERR");
  apb_check(REG_DESC_G + 12'h2, 32'h0004_5678, "DESC_G written with PSTRB 0001, read at + 2");
  apb_access(1'b1, REG_DESC_DL_LO + 12'h1, 32'hCAFE_F00D, value, err, 4'b0000, 3'b101);
  require(err === 1'b0, "write to DESC_DEADLINE_LO + 1 gave PSLVERR");
  apb_check(REG_DESC_DL_LO, 32'hCAFE_F00D, "DESC_DEADLINE_LO written with PSTRB 0000");
  apb_access(1'b0, REG_ID + 12'h1, 32'h0, value, err, 4'h0, 3'b010);
  require(err === 1'b0 && value === ID_VALUE, $sformatf(
          "ID read at + 1 with PPROT 010: %h, PSLVERR %b", value, err));

  // two refused descriptors give nonzero state for the read-only writes
  p   = new_packet(4, 1, 1, '{0, 0, 0, 0});
  bad = p.desc;
  bad.pkt_id = 8'h5A;
  bad.n_sc = 0;
  push_desc(bad, accepted);
  require(!accepted, "model took N_sc 0");
  push_desc(bad, accepted);
  apb_check(REG_LAST_EVENT, {16'h0, 8'h5A, 8'(BB_EV_DESC_INVALID)}, "LAST_EVENT after DESC_INVALID");
  expect_count(BB_EV_DESC_INVALID, 2);

  // writes to read-only registers are ignored without an error
  apb_read(REG_LAST_EVENT, last_event);
  apb_write(REG_ID, 32'hFFFF_FFFF);
  apb_write(REG_TIME_LO, 32'hFFFF_FFFF);
  apb_write(REG_TIME_HI, 32'hFFFF_FFFF);
  apb_write(REG_QUEUE_STATUS, 32'hFFFF_FFFF);
  apb_write(REG_LAST_EVENT, 32'h0);
  for (int n = 0; n < BB_EVENTS; n++) apb_write(REG_COUNT0 + 12'(4 * n), (n % 2) ? 32'h0 : 32'hFFFF_FFFF);
  apb_check(REG_ID, ID_VALUE, "ID after writes");
  apb_check(REG_QUEUE_STATUS, 32'h0, "QUEUE_STATUS after a write");
  apb_check(REG_LAST_EVENT, last_event, "LAST_EVENT after a write");
  for (int n = 0; n < BB_EVENTS; n++) expect_count(n, (n == BB_EV_DESC_INVALID) ? 2 : 0);
  apb_check(REG_STATUS, 32'(1 << BB_EV_DESC_INVALID), "STATUS after writes to the counters");
  check_time_unloaded("after writes to TIME_LO and TIME_HI");

  // write-only registers: a read returns zero without an error, and only
  // bit 0 set pushes or loads
  apb_check(REG_TIME_CMD, 32'h0, "TIME_CMD read");
  apb_check(REG_DESC_PUSH, 32'h0, "DESC_PUSH read");
  apb_write(REG_TIME_LOAD_LO, 32'h0000_1000);
  apb_write(REG_TIME_LOAD_HI, 32'h8000_0000);
  apb_write(REG_TIME_CMD, 32'h0);
  apb_write(REG_TIME_CMD, 32'hFFFF_FFFE);
  check_time_unloaded("after TIME_CMD writes without bit 0");

  // A valid descriptor staged with every reserved bit set. The pushes
  // without bit 0 must leave the queue empty, and the packet later runs
  // from what the staging registers took, in MMSE mode, so the row check
  // sees the QR mode bit go through.
  p = new_packet(6, 2, 2, '{1, 0, 0, 0});
  p.desc.qr_mmse = 1'b1;
  apb_write(REG_DESC_ID, 32'hFFFF_FF00 | 32'(p.desc.pkt_id));
  apb_write(REG_DESC_NSC, 32'hFFFF_E000 | 32'(p.desc.n_sc));
  apb_write(REG_DESC_NSYM, 32'hFFFF_0000 | 32'(p.desc.n_sym));
  apb_write(REG_DESC_STREAMS, 32'hFFF8_8888 | streams_word(p.desc));
  apb_write(REG_DESC_G, 32'hFFF8_0000 | g_word(p.desc));
  apb_write(REG_DESC_DL_LO, p.desc.deadline[31:0]);
  apb_write(REG_DESC_DL_HI, p.desc.deadline[63:32]);
  apb_write(REG_DESC_NRX, 32'hFFFF_FEF0 | nrx_word(p.desc));
  apb_check(REG_DESC_ID, 32'(p.desc.pkt_id), "DESC_ID with reserved bits written");
  apb_check(REG_DESC_NRX, nrx_word(p.desc), "DESC_NRX with reserved bits written");
  apb_check(REG_DESC_NSC, 32'(p.desc.n_sc), "DESC_NSC with reserved bits written");
  apb_check(REG_DESC_NSYM, 32'(p.desc.n_sym), "DESC_NSYM with reserved bits written");
  apb_check(REG_DESC_STREAMS, streams_word(p.desc), "DESC_STREAMS with reserved bits written");
  apb_check(REG_DESC_G, g_word(p.desc), "DESC_G with reserved bits written");
  apb_write(REG_DESC_PUSH, 32'h0);
  apb_write(REG_DESC_PUSH, 32'hFFFF_FFFE);
  apb_check(REG_QUEUE_STATUS, 32'h0, "QUEUE_STATUS after DESC_PUSH writes without bit 0");
  k = push_results.size();
  apb_write(REG_DESC_PUSH, 32'h1);
  require(push_results.size() == k + 1 && push_results[k] != 0,
          "model refused the descriptor staged with reserved bits");
  apb_check(REG_QUEUE_STATUS, 32'h1, "QUEUE_STATUS after one push");

  // counter clear: counters only, STATUS, LAST_EVENT and the enable as written
  apb_write(REG_CTRL, 32'h2);
  apb_check(REG_CTRL, 32'h0, "CTRL after writing the clear with the enable low");
  for (int n = 0; n < BB_EVENTS; n++) expect_count(n, 0);
  apb_check(REG_STATUS, 32'(1 << BB_EV_DESC_INVALID), "STATUS after a counter clear");
  apb_check(REG_LAST_EVENT, last_event, "LAST_EVENT after a counter clear");
  apb_write(REG_CTRL, 32'hFFFF_FFFD);
  apb_check(REG_CTRL, 32'h1, "CTRL after writing FFFFFFFD");

  // every unmapped word: PSLVERR, zero read data, and a write has no effect
  apb_write(REG_TIME_LOAD_LO, 32'h0000_2000);
  apb_write(REG_TIME_LOAD_HI, 32'h4000_0000);
  apb_write(REG_IRQ_ENABLE, 32'h0000_0155);
  read_mapped(saved);
  unmapped = 0;
  wrong    = 0;
  for (int word = 0; word < 1024; word++) begin
    logic [11:0] addr;
    logic read_err;
    logic [31:0] read_value;
    addr = 12'(4 * word);
    if (mapped(addr)) continue;
    unmapped++;
    apb_access(1'b0, addr + 12'(word % 4), 32'h0, read_value, read_err);
    apb_access(1'b1, addr + 12'(3 - word % 4), 32'hFFFF_FFFF, value, err);
    if (read_err !== 1'b1 || read_value !== 32'h0 || err !== 1'b1) begin
      wrong++;
      if (wrong <= 8)
        fail($sformatf("unmapped %h: read %h PSLVERR %b, write PSLVERR %b", addr, read_value,
                       read_err, err));
    end
  end
  $display("figures: %0d unmapped words read and written, %0d answered wrongly", unmapped, wrong);
  require(unmapped == 1024 - 22 - BB_EVENTS, $sformatf("%0d unmapped words", unmapped));
  read_mapped(after);
  foreach (saved[word])
    require(after.exists(word) && after[word] === saved[word], $sformatf(
            "%s read %h before the unmapped writes and %h after", reg_name(12'(4 * word)),
            saved[word], after.exists(word) ? after[word] : 32'hX));
  check_time_unloaded("after the unmapped writes");

  // the packet staged above, end to end
  apb_write(REG_STATUS, 32'hFFFF_FFFF);
  apb_check(REG_STATUS, 32'h0, "STATUS after writing ones");
  k = chan_tlast_cycles.size();
  queue_chan(p, chan_pace());
  wait_chan_last(k, t);
  queue_symbols(p, 0, p.n_sym, line_pace(), qr_ready_cycle(p, t));
  drain();
  require(sb.ready_of(p.id()) == p.n_sc * p.n_sym, "registers: the staged packet is not all ready");
  apb_check(REG_QUEUE_STATUS, 32'h0, "QUEUE_STATUS after the packet");

  // a second reset with every register away from its reset value
  foreach (RW_ADDR[r]) apb_write(RW_ADDR[r], 32'h5A3C_A5C3);
  push_desc(bad, accepted);
  push_desc(p.desc, accepted);
  apb_write(REG_CTRL, 32'h1);
  apb_write(REG_TIME_CMD, 32'h1);
  apb_read(REG_TIME_LO, value);
  apb_check(REG_QUEUE_STATUS, 32'h1, "QUEUE_STATUS before the second reset");
  do_reset(3);
  check_reset_values("after the second reset");
endtask

// event bookkeeping of test_events: counters, STATUS and LAST_EVENT expected
longint      event_expected     [BB_EVENTS];
logic [31:0] status_expected;
logic [31:0] last_event_expected;

// Every counter, STATUS and LAST_EVENT. A step raises delta events of one
// code for packet pkt, or none with code -1. LAST_EVENT is left out with
// pkt -1.
task automatic event_step(input string step, input int code, input longint delta,
                          input int pkt = -1);
  logic [31:0] value;
  if (code >= 0) begin
    event_expected[code] += delta;
    if (delta > 0) status_expected[code] = 1'b1;
    if (pkt >= 0) last_event_expected = {16'h0, 8'(pkt), 8'(code)};
  end
  for (int n = 0; n < BB_EVENTS; n++) begin
    apb_read(REG_COUNT0 + 12'(4 * n), value);
    require(longint'(value) == event_expected[n], $sformatf(
            "%s: %s counter %0d, expected %0d", step, event_names[n], value, event_expected[n]));
  end
  apb_read(REG_STATUS, value);
  require(value === status_expected, $sformatf(
          "%s: STATUS %h, expected %h", step, value, status_expected));
  if (code < 0 || pkt >= 0) begin
    apb_read(REG_LAST_EVENT, value);
    require(value === last_event_expected, $sformatf(
            "%s: LAST_EVENT %h, expected %h", step, value, last_event_expected));
  end
  $display("step %s checked at cycle %0d", step, cyc);
endtask

// irq in the two cycles after the write that ended at edge A: old, then new
task automatic irq_after_write(input string what, input bit old_level, input bit new_level);
  @(negedge clk);
  require(irq === old_level, $sformatf("%s: irq %b in the cycle after the write", what, irq));
  @(negedge clk);
  require(irq === new_level, $sformatf("%s: irq %b two cycles after the write", what, irq));
endtask

// a vector of a symbol other than 0 while no data packet is open, dropped at its join
task automatic stray_vector(input bb_packet p, input longint at_cycle = -1);
  bb_beat b;
  b          = p.vector_beat(1, 1, 2, 1'b0, 1'b1);
  b.at_cycle = at_cycle;
  u_rx_src.push(b);
endtask

// One register write at edge S + 1 and a stray vector joined at S + 1 +
// offset. Returns with the write done and the vector dropped.
task automatic write_against_drop(input bb_packet stray, input logic [11:0] addr,
                                  input logic [31:0] data, input int offset);
  longint setup;
  join_quiet();
  setup = cyc + 20;
  stray_vector(stray, setup + offset);
  wait_until_cycle(setup - 1);
  apb_write(addr, data);
  wait_cycles(4);
  require(apb_setup_cycle == setup && framing_drop_cycle == setup + 1 + offset, $sformatf(
          "%s write at edge %0d, vector dropped at %0d, planned %0d and %0d", reg_name(addr),
          apb_setup_cycle + 1, framing_drop_cycle, setup + 1, setup + 1 + offset));
endtask

// 16. every event code alone with its counter, STATUS bit and LAST_EVENT, then irq and the meeting rules
task automatic test_events();
  bb_packet group[4];
  bb_packet refused;
  bb_packet stray;
  bb_packet p;
  bb_packet q[4];
  bb_desc_t bad;
  bb_beat beats[$];
  bit accepted;
  longint t;
  longint start;
  longint deadline;
  longint dropped;
  logic [31:0] value;
  int k;

  foreach (event_expected[n]) event_expected[n] = 0;
  status_expected     = '0;
  apb_read(REG_LAST_EVENT, last_event_expected);
  apb_write(REG_PRIOR_WAIT, 16);

  // DESC_INVALID, with the packet id of each refused push
  p   = new_packet(4, 1, 1, '{0, 0, 0, 0});
  bad = p.desc;
  bad.pkt_id = 8'h31;
  bad.n_streams = 3'd5;
  push_desc(bad, accepted);
  event_step("DESC_INVALID, N_s 5", BB_EV_DESC_INVALID, 1, 8'h31);
  bad = p.desc;
  bad.pkt_id = 8'h32;
  bad.n_sym = 0;
  push_desc(bad, accepted);
  event_step("DESC_INVALID, N_sym 0", BB_EV_DESC_INVALID, 1, 8'h32);

  // QUEUE_OVERFLOW names the refused descriptor; the four queued packets
  // then run without an event
  next_id = 8'h40;
  foreach (group[n]) begin
    group[n] = new_packet(4, 1, 1, '{n % 5, 0, 0, 0});
    push_packet(group[n]);
  end
  refused = new_packet(4, 1, 1, '{0, 0, 0, 0});
  push_desc(refused.desc, accepted);
  require(!accepted, "model took a push to a full queue");
  apb_check(REG_QUEUE_STATUS, 32'd4, "QUEUE_STATUS with a full queue");
  event_step("QUEUE_OVERFLOW", BB_EV_QUEUE_OVERFLOW, 1, refused.id());

  // an invalid push to the full queue raises both, LAST_EVENT the lower code
  bad = refused.desc;
  bad.pkt_id = 8'h3F;
  bad.n_sc = 0;
  push_desc(bad, accepted);
  require(!accepted, "model took an invalid push to a full queue");
  event_expected[BB_EV_DESC_INVALID] += 1;
  event_step("QUEUE_OVERFLOW and DESC_INVALID", BB_EV_QUEUE_OVERFLOW, 1, 8'h3F);
  k = chan_tlast_cycles.size();
  foreach (group[n]) begin
    queue_chan(group[n], chan_pace());
    wait_chan_last(k + n, t);
    queue_symbols(group[n], 0, 1, line_pace(), qr_ready_cycle(group[n], t));
  end
  drain();
  foreach (group[n])
    require(sb.ready_of(group[n].id()) == 4, $sformatf("packet %0d not all ready", group[n].id()));
  event_step("four packets without an event", -1, 0);

  // FRAMING_DROP of a vector and of a channel beat, each with its TUSER packet id
  next_id = 8'h51;
  stray   = new_packet(4, 2, 1, '{0, 0, 0, 0});
  stray_vector(stray);
  join_quiet();
  wait_cycles(4);
  event_step("FRAMING_DROP of a vector", BB_EV_FRAMING_DROP, 1, 8'h51);
  p = new_packet(4, 1, 1, '{0, 0, 0, 0});
  p.chan_beats(beats, rng, full_rate());
  beats[3].last = 1'b1;
  k = chan_tlast_cycles.size();
  u_chan_src.push(beats[3]);
  wait_chan_last(k, t);
  wait_cycles(8);
  event_step("FRAMING_DROP of a channel beat", BB_EV_FRAMING_DROP, 1, p.id());

  // NOT_READY for data before its channel, then CHANNEL_DROP for the channel
  p = new_packet(4, 1, 1, '{1, 0, 0, 0});
  push_packet(p);
  queue_symbols(p, 0, 1, line_pace());
  drain();
  require(sb.not_ready_of(p.id()) == 4, "data before its channel: not all not ready");
  event_step("NOT_READY", BB_EV_NOT_READY, 4, p.id());
  k = chan_tlast_cycles.size();
  queue_chan(p, chan_pace());
  wait_chan_last(k, t);
  wait_cycles(8);
  event_step("CHANNEL_DROP", BB_EV_CHANNEL_DROP, 1, p.id());
  apb_check(REG_QUEUE_STATUS, 32'd0, "QUEUE_STATUS after the dropped channel");

  // DEADLINE_MISS for two descriptors whose channel never came in time
  deadline = cyc + 400;
  foreach (q[n]) q[n] = new_packet(4, 2, 1, '{0, 0, 0, 0});
  q[0].desc.deadline = 64'(deadline);
  q[1].desc.deadline = 64'(deadline + 1);
  push_packet(q[0]);
  push_packet(q[1]);
  wait_until_cycle(deadline - 20);
  expect_count(BB_EV_DEADLINE_MISS, event_expected[BB_EV_DEADLINE_MISS]);
  wait_until_cycle(deadline + 10);
  event_step("DEADLINE_MISS at the deadline", BB_EV_DEADLINE_MISS, 2, q[1].id());

  // a deadline already passed at the push
  q[2].desc.deadline = 64'(cyc - 50);
  push_packet(q[2]);
  wait_cycles(4);
  event_step("DEADLINE_MISS of a passed deadline", BB_EV_DEADLINE_MISS, 1, q[2].id());

  // all three served, each miss raised once
  k = chan_tlast_cycles.size();
  for (int n = 0; n < 3; n++) begin
    queue_chan(q[n], chan_pace());
    wait_chan_last(k + n, t);
    queue_symbols(q[n], 0, 2, line_pace(), qr_ready_cycle(q[n], t));
  end
  drain();
  for (int n = 0; n < 3; n++)
    require(sb.ready_of(q[n].id()) == 8, $sformatf("packet %0d not all ready", q[n].id()));
  event_step("late packets served", -1, 0);

  // a deadline that passes with the bank READY raises nothing
  q[3].desc.deadline = 64'(cyc + 1500);
  push_packet(q[3]);
  k = chan_tlast_cycles.size();
  queue_chan(q[3], full_rate());
  wait_chan_last(k, t);
  queue_symbols(q[3], 0, 2, line_pace(), longint'(q[3].desc.deadline) + 100);
  drain();
  require(first_vector_cycle[$-1] > longint'(q[3].desc.deadline),
          "the data of the READY packet started before its deadline");
  require(sb.ready_of(q[3].id()) == 8, "the packet past its deadline is not all ready");
  event_step("deadline passed with the bank READY", -1, 0);

  // INDEX_ERROR
  p = new_packet(4, 2, 1, '{2, 0, 0, 0});
  push_packet(p);
  k = chan_tlast_cycles.size();
  queue_chan(p, chan_pace());
  wait_chan_last(k, t);
  queue_symbols(p, 0, 1, line_pace(), qr_ready_cycle(p, t), 1'b0, -1, 5);
  join_quiet();

  // The second symbol's extra vector is flagged and has no beat, so it
  // times out: INDEX_ERROR and APRIORI_ERROR in one cycle, LAST_EVENT 4.
  wait_cycles(4);
  event_step("INDEX_ERROR", BB_EV_INDEX_ERROR, 1, p.id());
  queue_prior(p, 1, 0, full_rate());
  queue_symbols(p, 1, 1, line_pace(), -1, 1'b1, 0, 5);
  drain();
  require(sb.ready_of(p.id()) == 8 && sb.index_err_out == 2,
          "index error packet: not 8 ready vectors and two index errors");
  event_expected[BB_EV_APRIORI_ERROR] += 1;
  status_expected[BB_EV_APRIORI_ERROR] = 1'b1;
  event_step("INDEX_ERROR with APRIORI_ERROR", BB_EV_INDEX_ERROR, 1, p.id());

  // CHANNEL_LENGTH, early and late
  p = new_packet(4, 1, 1, '{0, 0, 0, 0});
  push_packet(p);
  k = chan_tlast_cycles.size();
  queue_chan(p, chan_pace(), 2);
  wait_chan_last(k, t);
  queue_symbols(p, 0, 1, line_pace(), qr_ready_cycle(p, t), 1'b0, -1, 3);
  drain();
  require(sb.ready_of(p.id()) == 3, "early TLAST: the three kept subcarriers are not ready");
  event_step("CHANNEL_LENGTH, early TLAST", BB_EV_CHANNEL_LENGTH, 1, p.id());
  p = new_packet(4, 1, 2, '{0, 1, 0, 0});
  push_packet(p);
  k = chan_tlast_cycles.size();
  queue_chan(p, chan_pace(), -1, 3);
  wait_chan_last(k, t);
  queue_symbols(p, 0, 1, line_pace(), qr_ready_cycle(p, t));
  drain();
  require(sb.ready_of(p.id()) == 4, "late TLAST: the packet is not all ready");
  event_step("CHANNEL_LENGTH, late TLAST", BB_EV_CHANNEL_LENGTH, 1, p.id());

  // APRIORI_ERROR: the beat of subcarrier 2 is missing
  p = new_packet(4, 2, 1, '{1, 0, 0, 0});
  push_packet(p);
  k = chan_tlast_cycles.size();
  queue_chan(p, chan_pace());
  wait_chan_last(k, t);
  queue_symbols(p, 0, 1, line_pace(), qr_ready_cycle(p, t));
  queue_prior(p, 1, 0, full_rate(), 2);
  queue_symbols(p, 1, 1, line_pace(), -1, 1'b1, 0);
  drain();
  event_step("APRIORI_ERROR", BB_EV_APRIORI_ERROR, 1, p.id());

  // an older beat dropped alone names the packet of the vector at the join
  p = new_packet(4, 2, 1, '{1, 0, 0, 0});
  push_packet(p);
  k = chan_tlast_cycles.size();
  queue_chan(p, chan_pace());
  wait_chan_last(k, t);
  queue_symbols(p, 0, 1, line_pace(), qr_ready_cycle(p, t));
  queue_prior(p, 1, 0, full_rate(), -1, 1);
  queue_symbols(p, 1, 1, line_pace(), -1, 1'b1, 0);
  drain();
  event_step("APRIORI_ERROR of an older beat", BB_EV_APRIORI_ERROR, 1, p.id());

  // OVERRUN counts every dropped vector
  dropped = sb.dropped;
  p = new_packet(128, 1, 1, '{0, 0, 0, 0});
  run_packet(p, full_rate(), full_rate(), start);
  add_stall(start + LATENCY + 10, 100);
  drain();
  dropped = sb.dropped - dropped;
  require(dropped > 0, "stall of 100 cycles dropped nothing");
  event_step("OVERRUN", BB_EV_OVERRUN, dropped, p.id());

  // PACKET_SKIPPED by the channel side, then by the data side. The skipped
  // descriptor has every field at its largest valid value.
  group[0] = new_packet(4096, 1, 4, '{5, 5, 5, 5});
  group[1] = new_packet(4, 1, 1, '{3, 0, 0, 0});
  group[0].desc.pkt_id = 8'hFF;
  group[0].desc.n_sym  = 16'hFFFF;
  group[0].desc.g      = 16'hFFFF;
  group[0].desc.g_exp  = 3'h7;
  push_packet(group[0]);
  push_packet(group[1]);
  k = chan_tlast_cycles.size();
  queue_chan(group[1], chan_pace());
  wait_chan_last(k, t);
  wait_cycles(8);
  event_step("PACKET_SKIPPED by the channel side", BB_EV_PACKET_SKIPPED, 1, group[0].id());
  queue_symbols(group[1], 0, 1, line_pace(), qr_ready_cycle(group[1], t));
  drain();
  require(sb.ready_of(group[1].id()) == 4, "packet after the skip not all ready");
  event_step("PACKET_SKIPPED by the data side", BB_EV_PACKET_SKIPPED, 1, group[0].id());
  apb_check(REG_QUEUE_STATUS, 32'd0, "QUEUE_STATUS after the skips");

  // every code has happened: irq follows each IRQ_ENABLE bit alone, one
  // cycle after the register changes
  require(status_expected == 32'h7FF, $sformatf("STATUS %h before the irq checks", status_expected));
  require(irq === 1'b0, "irq high with IRQ_ENABLE clear");
  for (int n = 0; n < BB_EVENTS; n++) begin
    apb_write(REG_IRQ_ENABLE, 32'(1 << n));
    irq_after_write($sformatf("IRQ_ENABLE bit %0d set", n), 1'b0, 1'b1);
    apb_write(REG_IRQ_ENABLE, 32'h0);
    irq_after_write($sformatf("IRQ_ENABLE bit %0d cleared", n), 1'b1, 1'b0);
  end
  apb_write(REG_IRQ_ENABLE, 32'hFFFF_F800);
  irq_after_write("IRQ_ENABLE reserved bits", 1'b0, 1'b0);
  apb_check(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after writing the reserved bits");

  // W1C: zeros and reserved bits clear nothing, each bit clears alone
  apb_write(REG_IRQ_ENABLE, 32'h7FF);
  irq_after_write("IRQ_ENABLE all set", 1'b0, 1'b1);
  apb_write(REG_STATUS, 32'h0);
  apb_write(REG_STATUS, 32'hFFFF_F800);
  apb_check(REG_STATUS, 32'h7FF, "STATUS after writing zeros and reserved bits");
  for (int n = 0; n < BB_EVENTS; n++) begin
    apb_write(REG_STATUS, 32'(1 << n));
    status_expected[n] = 1'b0;
    irq_after_write($sformatf("STATUS bit %0d cleared", n), 1'b1, n < BB_EVENTS - 1);
    apb_check(REG_STATUS, status_expected, $sformatf("STATUS after clearing bit %0d", n));
  end

  // An event raises irq while its bit is enabled
  next_id = 8'hE1;
  stray   = new_packet(4, 1, 1, '{0, 0, 0, 0});
  stray_vector(stray);
  join_quiet();
  wait_cycles(4);
  require(irq === 1'b1, "irq low after an enabled event");
  event_step("FRAMING_DROP with irq enabled", BB_EV_FRAMING_DROP, 1, 8'hE1);
  apb_write(REG_IRQ_ENABLE, 32'h0);

  // No event is lost to a W1C or a counter clear in the cycle of the event
  // or the one before. The cycle after is in test_event_timing.
  write_against_drop(stray, REG_STATUS, 32'h2, 1);
  event_expected[BB_EV_FRAMING_DROP] += 1;
  event_step("W1C the edge before the event", -1, 0);
  write_against_drop(stray, REG_STATUS, 32'h2, 0);
  event_expected[BB_EV_FRAMING_DROP] += 1;
  event_step("W1C at the event's edge", -1, 0);
  write_against_drop(stray, REG_CTRL, 32'h3, 1);
  foreach (event_expected[n]) event_expected[n] = 0;
  event_expected[BB_EV_FRAMING_DROP] = 1;
  event_step("counter clear the edge before the event", -1, 0);
  write_against_drop(stray, REG_CTRL, 32'h3, 0);
  event_expected[BB_EV_FRAMING_DROP] = 1;
  event_step("counter clear at the event's edge", -1, 0);
  apb_check(REG_LAST_EVENT, {16'h0, 8'hE1, 8'(BB_EV_FRAMING_DROP)}, "LAST_EVENT after the stray vectors");
endtask

// Cycle of the first read, set up at setup_from + 0 to 3, that shows the
// event of edge J. Each try uses its own stray vector. Returns J + 4 if
// none did.
task automatic first_status_read(input bb_packet stray, input int code, output longint lag);
  logic [31:0] value;
  lag = 4;
  for (int k = 0; k < 4 && lag == 4; k++) begin
    longint join_edge;
    apb_write(REG_STATUS, 32'(1 << code));
    join_quiet();
    join_edge = cyc + 21;
    stray_vector(stray, join_edge - 1);
    wait_until_cycle(join_edge + k - 1);
    apb_read(REG_STATUS, value);
    require(framing_drop_cycle == join_edge && apb_setup_cycle == join_edge + k, $sformatf(
            "read set up in %0d, vector dropped at %0d, planned %0d and %0d", apb_setup_cycle,
            framing_drop_cycle, join_edge + k, join_edge));
    if (value[code]) lag = k;
  end
endtask

// 17. cycle of each effect of an event: STATUS, counter, irq, and the
// meeting rules one cycle apart
task automatic test_event_timing();
  bb_packet stray;
  bb_packet p;
  bb_packet q[4];
  logic [31:0] value;
  logic [31:0] base;
  longint t;
  int tlasts;
  longint lag;
  longint deadline;
  longint join_edge;
  longint high;

  // A vector dropped at edge J sets STATUS for a read set up in cycle J + 1.
  next_id = 8'hE1;
  stray   = new_packet(4, 1, 1, '{0, 0, 0, 0});
  first_status_read(stray, BB_EV_FRAMING_DROP, lag);
  $display("figures: FRAMING_DROP at edge J shows in STATUS from a read set up in J + %0d", lag);
  require(lag == 1, $sformatf(
          "FRAMING_DROP at edge J: STATUS shows it from a read set up in J + %0d, expected J + 1", lag));

  // irq rises in the cycle after the bit is set, J + 2
  apb_write(REG_STATUS, 32'h2);
  apb_write(REG_IRQ_ENABLE, 32'h2);
  join_quiet();
  join_edge = cyc + 20;
  stray_vector(stray, join_edge - 1);
  wait_until_cycle(join_edge);
  high = -1;
  for (int k = 1; k <= 5 && high < 0; k++) begin
    @(negedge clk);
    if (irq === 1'b1) high = cyc - join_edge;
  end
  $display("figures: irq high from cycle J + %0d after an event at edge J", high);
  require(framing_drop_cycle == join_edge && high == 2, $sformatf(
          "irq high from J + %0d after a drop at edge %0d (planned %0d), expected J + 2", high,
          framing_drop_cycle, join_edge));
  apb_write(REG_IRQ_ENABLE, 32'h0);

  // W1C and counter clear in the cycle after the event clear it
  apb_write(REG_STATUS, 32'h2);
  write_against_drop(stray, REG_STATUS, 32'h2, -1);
  apb_read(REG_STATUS, value);
  require(value[BB_EV_FRAMING_DROP] === 1'b0, $sformatf(
          "W1C the edge after a FRAMING_DROP: STATUS %h, bit 1 must be clear", value));
  write_against_drop(stray, REG_CTRL, 32'h3, -1);
  expect_count(BB_EV_FRAMING_DROP, 0);

  // NOT_READY takes effect at the join edge J, so a read set up in J + 1
  // shows it and one in J does not. One vector a symbol of a packet whose
  // channel comes after its data, read at J + 0 to J + 3 of its own join.
  p = new_packet(1, 4, 1, '{0, 0, 0, 0});
  push_packet(p);
  apb_read(REG_COUNT0 + 12'(4 * BB_EV_NOT_READY), base);
  lag = 4;
  for (int n = 0; n < 4; n++) begin
    join_quiet();
    join_edge = cyc + 20;
    send_vector(p, n, 0, 1'b0, 1'b1, join_edge - 1);
    wait_until_cycle(join_edge + n - 1);
    apb_read(REG_COUNT0 + 12'(4 * BB_EV_NOT_READY), value);
    require(vector_join_cycle == join_edge && apb_setup_cycle == join_edge + n, $sformatf(
            "NOT_READY read set up in %0d, vector joined at %0d, planned %0d and %0d",
            apb_setup_cycle, vector_join_cycle, join_edge + n, join_edge));
    if (value > base + n && lag == 4) lag = n;
  end
  $display("figures: NOT_READY at join edge J shows from a read set up in J + %0d", lag);
  require(lag == 1, $sformatf(
          "NOT_READY shows from a read set up in J + %0d, expected J + 1", lag));
  apb_check(REG_LAST_EVENT, {16'h0, 8'(p.id()), 8'(BB_EV_NOT_READY)}, "LAST_EVENT after NOT_READY");
  tlasts = chan_tlast_cycles.size();
  queue_chan(p, chan_pace());
  wait_chan_last(tlasts, t);
  wait_cycles(8);
  apb_check(REG_QUEUE_STATUS, 32'd0, "QUEUE_STATUS after the dropped channel");

  // PACKET_SKIPPED takes effect an edge after the join J of the opening
  // vector that skips its descriptor, so a read set up in J + 2 shows it and
  // one in J + 1 does not. Both channels come after the data and are dropped.
  lag = 4;
  for (int n = 0; n < 4; n++) begin
    bb_packet skipped;
    skipped = new_packet(1, 1, 1, '{0, 0, 0, 0});
    p = new_packet(1, 1, 1, '{0, 0, 0, 0});
    push_packet(skipped);
    push_packet(p);
    apb_read(REG_COUNT0 + 12'(4 * BB_EV_PACKET_SKIPPED), base);
    join_quiet();
    join_edge = cyc + 20;
    send_vector(p, 0, 0, 1'b0, 1'b1, join_edge - 1);
    wait_until_cycle(join_edge + n - 1);
    apb_read(REG_COUNT0 + 12'(4 * BB_EV_PACKET_SKIPPED), value);
    require(vector_join_cycle == join_edge && apb_setup_cycle == join_edge + n, $sformatf(
            "PACKET_SKIPPED read set up in %0d, vector joined at %0d, planned %0d and %0d",
            apb_setup_cycle, vector_join_cycle, join_edge + n, join_edge));
    if (value > base && lag == 4) lag = n;
    tlasts = chan_tlast_cycles.size();
    queue_chan(skipped, chan_pace());
    queue_chan(p, chan_pace());
    wait_chan_last(tlasts + 1, t);
    wait_cycles(8);
    apb_check(REG_QUEUE_STATUS, 32'd0, "QUEUE_STATUS after the skipped packet");
  end
  $display("figures: PACKET_SKIPPED at join edge J shows from a read set up in J + %0d", lag);
  require(lag == 2, $sformatf(
          "PACKET_SKIPPED shows from a read set up in J + %0d, expected J + 2", lag));

  // DEADLINE_MISS of deadline D is raised at the end of cycle D and takes
  // effect two edges later, so a read set up in D + 3 shows it and one in
  // D + 2 does not. Four descriptors, read at D + 0 to D + 3 of their own
  // deadlines.
  deadline = cyc + 300;
  foreach (q[n]) begin
    q[n] = new_packet(4, 1, 1, '{0, 0, 0, 0});
    q[n].desc.deadline = 64'(deadline + 20 * n);
    push_packet(q[n]);
  end
  lag = 4;
  foreach (q[n]) begin
    wait_until_cycle(deadline + 20 * n + n - 1);
    apb_read(REG_COUNT0 + 12'(4 * BB_EV_DEADLINE_MISS), value);
    require(apb_setup_cycle == deadline + 20 * n + n, "deadline read not at its planned cycle");
    if (value > n && lag == 4) lag = n;
    $display("deadline %0d: DEADLINE_MISS count %0d in a read set up in D + %0d", n, value, n);
  end
  $display("figures: DEADLINE_MISS at deadline D shows from a read set up in D + %0d", lag);
  require(lag == 3, $sformatf(
          "DEADLINE_MISS shows from a read set up in D + %0d, expected D + 3", lag));
  expect_count(BB_EV_DEADLINE_MISS, 4);
endtask

// 18. settings written during a packet's channel and data reach only the next packet
task automatic test_settings_swap();
  bb_packet p[3];
  logic [31:0] settings[4];
  longint t;
  longint sent;
  int k;
  settings[0] = settings_word(0, 0, 2, 127, 2);
  settings[1] = settings_word(1, 1, 0, 9, 0);
  settings[2] = settings_word(0, 1, 3, 40, 1);
  settings[3] = settings_word(1, 0, 1, 100, 3);
  p[0] = new_packet(16, 4, 2, '{1, 0, 0, 0});
  p[1] = new_packet(16, 4, 3, '{0, 2, 1, 0});
  p[2] = new_packet(16, 2, 2, '{2, 1, 0, 0});
  write_settings(settings[0]);
  foreach (p[n]) push_packet(p[n]);

  // settings 1 written after the first packet's start beat, before its TLAST
  k      = chan_tlast_cycles.size();
  sent = chan_beats;
  queue_chan(p[0], chan_pace());
  do @(negedge clk); while (chan_beats < sent + 8);
  write_settings(settings[1]);
  require(chan_tlast_cycles.size() == k, "settings_swap: the first channel ended before the write");
  wait_chan_last(k, t);

  // settings 2 written in the middle of the first packet's data, then the
  // second channel; each packet has a plain and a flagged pass
  sent = u_rx_src.accepted;
  queue_symbols(p[0], 0, 2, line_pace(), qr_ready_cycle(p[0], t));
  queue_symbols(p[0], 2, 2, line_pace(), -1, 1'b1, 0);
  queue_prior(p[0], 2, 0, prior_pace());
  queue_prior(p[0], 3, 1, prior_pace());
  do @(negedge clk); while (u_rx_src.accepted < sent + 24);
  write_settings(settings[2]);
  require(u_rx_src.accepted < sent + 64, "settings_swap: the first packet's data ended before the write");
  apb_check(REG_SETTINGS, settings[2], "SETTINGS read back at once");
  queue_chan(p[1], chan_pace());
  wait_chan_last(k + 1, t);

  // settings 3 in the middle of the second packet's data, then the third channel
  do @(negedge clk); while (!u_rx_src.idle());
  sent = u_rx_src.accepted;
  queue_symbols(p[1], 0, 2, line_pace(), qr_ready_cycle(p[1], t));
  queue_symbols(p[1], 2, 2, line_pace(), -1, 1'b1, 0);
  queue_prior(p[1], 2, 0, prior_pace());
  queue_prior(p[1], 3, 1, prior_pace());
  do @(negedge clk); while (u_rx_src.accepted < sent + 40);
  write_settings(settings[3]);
  require(u_rx_src.accepted < sent + 64, "settings_swap: the second packet's data ended before the write");
  queue_chan(p[2], chan_pace());
  wait_chan_last(k + 2, t);
  queue_symbols(p[2], 0, 1, line_pace(), qr_ready_cycle(p[2], t));
  queue_symbols(p[2], 1, 1, line_pace(), -1, 1'b1, 0);
  queue_prior(p[2], 1, 0, prior_pace());
  drain();

  foreach (p[n])
    require(sb.ready_of(p[n].id()) == p[n].n_sc * p[n].n_sym, $sformatf(
            "settings_swap: packet %0d not all ready", p[n].id()));
  require(sb.apriori_used_out == 16 * 5, $sformatf(
          "settings_swap: %0d vectors used a-priori beats, expected 80", sb.apriori_used_out));
endtask

// 19. with the enable low, open packets run on and start beats wait
task automatic test_enable();
  bb_packet p;
  bb_packet q;
  bb_seen_t seen;
  longint t;
  longint sent;
  longint joined;
  longint enable_edge;
  int k;
  p = new_packet(16, 3, 2, '{1, 0, 0, 0});
  q = new_packet(16, 2, 2, '{0, 2, 0, 0});
  push_packet(p);
  push_packet(q);

  // cleared inside the first channel, which still runs to its TLAST
  k    = chan_tlast_cycles.size();
  sent = chan_beats;
  queue_chan(p, chan_pace());
  do @(negedge clk); while (chan_beats < sent + 6);
  apb_write(REG_CTRL, 32'h0);
  require(chan_tlast_cycles.size() == k, "enable: the channel ended before the write");
  wait_chan_last(k, t);

  // the data start waits in its slice until the enable is set again
  joined = sb.vectors_in;
  queue_symbols(p, 0, p.n_sym, line_pace(), qr_ready_cycle(p, t));
  wait_until_cycle(qr_ready_cycle(p, t) + 100);
  require(sb.vectors_in == joined && bb_model_held(1) == 2,
          "enable: the data start went ahead with the enable low");
  apb_write(REG_CTRL, 32'h1);
  enable_edge = apb_setup_cycle + 1;

  // cleared in the middle of the data, which runs on to the packet's end,
  // while the next channel's start beat waits
  do @(negedge clk); while (sb.vectors_in < joined + 20);
  apb_write(REG_CTRL, 32'h0);
  require(sb.vectors_in < joined + 48, "enable: the data ended before the write");
  k    = chan_tlast_cycles.size();
  sent = chan_beats;
  queue_chan(q, full_rate());
  do @(negedge clk); while (sb.vectors_in < joined + 48 && cyc < enable_edge + 2000);
  require(sb.vectors_in == joined + 48, "enable: the open packet stopped with the enable low");
  wait_cycles(300);
  require(chan_tlast_cycles.size() == k && chan_beats - sent <= 3, $sformatf(
          "enable: %0d channel beats taken with the enable low", chan_beats - sent));
  apb_write(REG_CTRL, 32'h1);
  wait_chan_last(k, t);
  queue_symbols(q, 0, q.n_sym, line_pace(), qr_ready_cycle(q, t));
  drain();

  seen = sb.seen_of(p.id(), 0, 0);
  require(seen.stamp == enable_edge, $sformatf(
          "enable: opening vector stamp %0d, enable set at edge %0d", seen.stamp, enable_edge));
  require(sb.ready_of(p.id()) == 48 && sb.ready_of(q.id()) == 32,
          "enable: the two packets are not all ready");
endtask

// 20. a channel start beat that waits for a bank takes the settings of the
// cycle it claims one, not those of its port transfer
task automatic test_settings_bank_wait();
  bb_packet p[3];
  logic [31:0] settings[2];
  longint t[3];
  longint sent;
  int k;
  settings[0] = settings_word(0, 0, 2, 127, 2);
  settings[1] = settings_word(1, 1, 4, 17, 3);
  p[0] = new_packet(16, 2, 2, '{1, 0, 0, 0});
  p[1] = new_packet(16, 2, 2, '{0, 1, 0, 0});
  p[2] = new_packet(16, 2, 2, '{1, 1, 0, 0});
  write_settings(settings[0]);
  foreach (p[n]) push_packet(p[n]);

  // the first two packets hold both banks
  k = chan_tlast_cycles.size();
  queue_chan(p[0], chan_pace());
  queue_chan(p[1], chan_pace());
  wait_chan_last(k, t[0]);
  wait_chan_last(k + 1, t[1]);

  // the third start beat passes the port and waits in the slice
  sent = chan_beats;
  queue_chan(p[2], full_rate());
  wait_cycles(100);
  require(chan_beats > sent && chan_tlast_cycles.size() == k + 2,
          "bank_wait: the third channel did not wait for a bank");
  write_settings(settings[1]);

  // the first packet's data frees its bank
  queue_symbols(p[0], 0, 1, line_pace(), qr_ready_cycle(p[0], t[0]));
  queue_symbols(p[0], 1, 1, line_pace(), -1, 1'b1, 0);
  queue_prior(p[0], 1, 0, full_rate());
  wait_chan_last(k + 2, t[2]);
  queue_symbols(p[1], 0, 1, line_pace(), qr_ready_cycle(p[1], t[1]));
  queue_symbols(p[1], 1, 1, line_pace(), -1, 1'b1, 0);
  queue_prior(p[1], 1, 0, full_rate());
  do @(negedge clk); while (!u_rx_src.idle());
  queue_symbols(p[2], 0, 1, line_pace(), qr_ready_cycle(p[2], t[2]));
  queue_symbols(p[2], 1, 1, line_pace(), -1, 1'b1, 0);
  queue_prior(p[2], 1, 0, full_rate());
  drain();
  foreach (p[n])
    require(sb.ready_of(p[n].id()) == 32, $sformatf("bank_wait: packet %0d not all ready", p[n].id()));
  require(sb.apriori_used_out == 48, $sformatf(
          "bank_wait: %0d vectors used a-priori beats, expected 48", sb.apriori_used_out));
endtask

// 21. within an open packet the channel is placed by count and the data's
// symbol and packet id are carried, not checked. The antenna group is
// checked, so the 8-antenna packet keeps it.
task automatic test_tuser_unchecked();
  bb_packet p;
  bb_beat beats[$];
  longint t;
  longint start;
  int k;
  for (int unsigned n_rx = 4; n_rx <= 8; n_rx += 4) begin
    p = new_packet(8, 2, 2, '{1, 0, 0, 0}, -1.0, n_rx);
    push_packet(p);

    // channel beats after the first with other fields, one of them a start beat's
    beats.delete();
    p.chan_beats(beats, rng, chan_pace());
    for (int n = 1; n < beats.size(); n++) begin
      bb_chan_user_t user;
      user            = bb_chan_user_t'(beats[n].user[$bits(bb_chan_user_t)-1:0]);
      user.subcarrier = (n == 5) ? '0 : BB_SC_W'(rng.below(4096));
      user.column     = (n == 5) ? '0 : 2'(rng.below(4));
      user.pkt_id     = 8'(rng.below(256));
      beats[n].user   = 33'(user);
    end
    k = chan_tlast_cycles.size();
    foreach (beats[n]) u_chan_src.push(beats[n]);
    wait_chan_last(k, t);

    // vectors after the opening one with other symbols and packet ids; the
    // second symbol starts with symbol 0 as an opening vector would
    start = qr_ready_cycle(p, t);
    beats.delete();
    p.symbol_beats(beats, rng, line_pace(), 0, 0, 1'b0);
    p.symbol_beats(beats, rng, line_pace(), 1, 1, 1'b0);
    for (int n = 1; n < beats.size(); n++) begin
      bb_rx_user_t user;
      user        = bb_rx_user_t'(beats[n].user);
      user.symbol = (n == 8) ? '0 : BB_SYM_W'(rng.below(4096));
      user.pkt_id = 8'(rng.below(256));
      beats[n].user = 33'(user);
    end
    beats[0].at_cycle = start;
    foreach (beats[n]) u_rx_src.push(beats[n]);
    drain();

    require(sb.ready_out == 4 * n_rx && sb.not_ready_out == 0 && sb.index_err_out == 0,
            $sformatf("tuser_unchecked: %0d ready, %0d not ready, %0d index errors of %0d",
                      sb.ready_out, sb.not_ready_out, sb.index_err_out, 4 * n_rx));
    for (int n = 0; n < BB_EVENTS; n++) expect_count(n, 0);
    apb_check(REG_QUEUE_STATUS, 32'h0, "tuser_unchecked: QUEUE_STATUS");
  end
endtask
