// Descriptor ownership by the two sides, bound into bb_desc_queue
module bb_queue_props #(
    parameter bb_pkg::bb_cfg_t CFG = bb_pkg::BB_CFG_PRODUCT,
    // width of one queue entry: the descriptor, the tag, then FLAG_W flags
    parameter int unsigned ENTRY_W = 1,
    // width of one departed record: the packet id, then four flags
    parameter int unsigned GONE_W = 1,
    localparam int unsigned DEPTH = CFG.desc_depth,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned TAG_W = $clog2(2 * DEPTH),
    localparam int unsigned IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned AGE_W = bb_pkg::BB_NSC_W + 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              desc_push,
    input bb_pkg::bb_desc_t                  desc,
    input logic   [  DEPTH-1:0]              valid_q,
    input logic   [  DEPTH-1:0][ENTRY_W-1:0] entry_q,
    input logic   [  DEPTH-1:0][ENTRY_W-1:0] entry_upd,
    input logic   [COUNT_W-1:0]              count_q,
    input logic   [bb_pkg::BB_PKT_W-1:0]     chan_probe_id,
    input logic                              chan_probe_start,
    input logic                              chan_bank_wait,
    input logic                              chan_take,
    input logic                              chan_hit,
    input logic   [  IDX_W-1:0]              chan_idx,
    input logic   [  DEPTH-1:0]              chan_skip,
    input logic                              chan_take_drop,
    input logic                              chan_take_bank,
    input logic   [bb_pkg::BB_PKT_W-1:0]     data_probe_id,
    input logic                              data_probe_open,
    input logic                              data_head_valid,
    input logic                              data_take,
    input logic                              data_hit,
    input logic   [  IDX_W-1:0]              data_idx,
    input logic   [  DEPTH-1:0]              data_skip,
    input logic                              data_hit_has_bank,
    input logic   [  TAG_W-1:0]              data_hit_tag,
    input logic                              open_any,
    input logic                              data_open_has_bank,
    input logic   [  TAG_W-1:0]              data_open_tag,
    input logic                              data_finish,
    input logic                              data_release,
    input logic   [  TAG_W-1:0]              data_release_tag,
    input logic   [bb_pkg::BB_PKT_W-1:0]     prior_probe_id,
    input logic                              prior_ahead_hit,
    input logic   [        1:0]              bank_ready,
    input logic   [        1:0]              bank_release,
    input logic   [        1:0]              bank_data_done,
    input logic   [        1:0]              overdue_q,
    input logic   [        1:0][  AGE_W-1:0] age_q,
    input logic                              ev_packet_skipped,
    input logic   [bb_pkg::BB_PKT_W-1:0]     ev_skipped_pkt,
    input logic   [  DEPTH-1:0]              leave,
    input logic   [  DEPTH-1:0]              evict,
    input logic   [  DEPTH-1:0]              gone_valid_q,
    input logic   [  DEPTH-1:0][ GONE_W-1:0] gone_q
);

  import bb_pkg::*;

  localparam int unsigned FLAG_W = 18;
  localparam int unsigned DESC_W = $bits(bb_desc_t);
  // flag positions from the low end of an entry
  localparam int unsigned GIVEN_UP_BIT = 17;
  localparam int unsigned CHAN_TAKEN_BIT = 16;
  localparam int unsigned CHAN_DONE_BIT = 15;
  localparam int unsigned DATA_TAKEN_BIT = 14;
  localparam int unsigned DATA_OPEN_BIT = 13;
  localparam int unsigned DATA_DONE_BIT = 12;
  localparam int unsigned DATA_RELEASED_BIT = 11;
  localparam int unsigned HAS_BANK_BIT = 10;
  localparam int unsigned BANK_BIT = 9;
  localparam int unsigned SKIP_CHAN_BIT = 8;
  localparam int unsigned SKIP_DATA_BIT = 7;
  localparam int unsigned MISSED_BIT = 5;
  // and of a departed record
  localparam int unsigned GONE_FLAG_W = 4;
  localparam int unsigned GONE_CHAN_BIT = 3;
  localparam int unsigned GONE_DATA_BIT = 2;
  localparam int unsigned GONE_EVICT_BIT = 1;

  // The entry is passed as bits, because a bind cannot name the queue's own
  // entry type. A changed entry layout stops the elaboration here.
  if (ENTRY_W != DESC_W + TAG_W + FLAG_W) begin : g_bad_entry
    $error("bb_queue_props: entry of %0d bits does not match its layout", ENTRY_W);
  end

  if (GONE_W != BB_PKT_W + GONE_FLAG_W) begin : g_bad_gone
    $error("bb_queue_props: departed record of %0d bits does not match its layout", GONE_W);
  end

  // the queue's own descriptors, of which the checks read only some fields
  /* verilator lint_off UNUSEDSIGNAL */
  bb_desc_t [DEPTH-1:0] queued;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      queued[s] = entry_q[s][FLAG_W+TAG_W+:DESC_W];
    end
  end

  // a push the specification accepts
  logic desc_valid;
  logic push_taken;

  always_comb begin
    desc_valid = (desc.n_sc != '0) && (desc.n_sc <= BB_NSC_W'(CFG.subcarriers)) &&
        (desc.n_sym != '0) && (desc.n_streams != '0) && (desc.n_streams <= 3'(BB_STREAMS)) &&
        ((desc.n_rx == 4'd4) || (desc.n_rx == 4'd8));
    for (int j = 0; j < BB_STREAMS; j++) begin
      if ((3'(j) < desc.n_streams) && (desc.mods[j] > BB_MOD_MAX)) begin
        desc_valid = 1'b0;
      end
    end
  end

  logic push_full;

  assign push_full = desc_push && (count_q == COUNT_W'(DEPTH)) && desc_valid;
  assign push_taken = desc_push && desc_valid && ((count_q < COUNT_W'(DEPTH)) || (evict != '0));

  // Our own record of every queued descriptor. It follows the queue's
  // compaction rather than the tags, so it does not rely on them. The finish
  // age counts the cycles since the data side finished the packet, up to 3.
  typedef struct packed {
    bb_desc_t   desc;
    logic       chan_seen;
    logic       chan_done;
    logic       chan_lost;
    logic       bank_held;
    logic       bank;
    logic       given_up;
    logic       data_seen;
    logic       data_open;
    logic       data_done;
    logic       data_released;
    logic [1:0] finish_age;
    logic [2:0] skips;
  } record_t;

  logic    [DEPTH-1:0] shadow_valid_q;
  record_t [DEPTH-1:0] shadow_q;
  record_t [DEPTH-1:0] shadow_upd;
  logic    [DEPTH-1:0] shadow_valid_next;
  record_t [DEPTH-1:0] shadow_next;

  // Banks whose holder was evicted, until their release. Only a queue of two
  // entries evicts a holder.
  logic [1:0] evicted_q;
  logic [1:0] evicted_next;

  // both probes looked up in our record
  logic [DEPTH-1:0] chan_first;
  logic [DEPTH-1:0] chan_before;
  logic [DEPTH-1:0] data_first;
  logic [DEPTH-1:0] data_before;

  always_comb begin
    logic [DEPTH-1:0] chan_cand;
    logic [DEPTH-1:0] data_cand;
    logic [DEPTH-1:0] chan_match;
    logic [DEPTH-1:0] data_match;
    for (int s = 0; s < DEPTH; s++) begin
      chan_cand[s]  = shadow_valid_q[s] && !shadow_q[s].chan_seen;
      data_cand[s]  = shadow_valid_q[s] && !shadow_q[s].data_seen;
      chan_match[s] = chan_cand[s] && (shadow_q[s].desc.pkt_id == chan_probe_id);
      data_match[s] = data_cand[s] && (shadow_q[s].desc.pkt_id == data_probe_id);
    end
    chan_first  = chan_match & ~(chan_match - 1'b1);
    data_first  = data_match & ~(data_match - 1'b1);
    chan_before = (chan_first != '0) ? (chan_cand & (chan_first - 1'b1)) : '0;
    data_before = (data_first != '0) ? (data_cand & (data_first - 1'b1)) : '0;
  end

  // waiting start beat and opening vector
  // A beat that is taken at this edge no longer waits, so its take is what
  // counts for the eviction.
  logic [DEPTH-1:0] start_waits_on;
  logic [DEPTH-1:0] open_waits_on;

  assign start_waits_on = (chan_probe_start && !chan_take) ? chan_first : '0;
  assign open_waits_on  = (data_probe_open && !data_take) ? data_first : '0;

  // Bank holders, the keepers behind the first, and the earlier of two
  // keepers that the data side has not reached. A holder keeps its bank until
  // its channel is given up. An opening vector at the join reaches its match
  // and every entry ahead of it, also in the cycle of its take. A bank on its
  // way back, after a give-up or an eviction, is the one that a waiting start
  // beat will claim.
  logic [DEPTH-1:0] reached;
  logic [DEPTH-1:0] holder;
  logic [DEPTH-1:0] keeper;
  logic [DEPTH-1:0] unreached;
  logic [DEPTH-1:0] later_keeper;
  logic [DEPTH-1:0] earlier_unreached;
  logic [      1:0] bank_busy;
  logic [      1:0] bank_returning;
  logic             returning_bank;

  always_comb begin
    bank_busy = evicted_q;
    bank_returning = evicted_q;
    for (int s = 0; s < DEPTH; s++) begin
      reached[s] = shadow_q[s].data_seen ||
          ((data_take || data_probe_open) && (data_first[s] || data_before[s]));
      holder[s] = shadow_valid_q[s] && shadow_q[s].bank_held;
      keeper[s] = holder[s] && !shadow_q[s].given_up;
      if (holder[s]) begin
        bank_busy[shadow_q[s].bank] = 1'b1;
      end
      if (holder[s] && shadow_q[s].given_up) begin
        bank_returning[shadow_q[s].bank] = 1'b1;
      end
    end
    unreached = keeper & ~reached;
    later_keeper = keeper & (keeper - 1'b1);
    earlier_unreached = ((unreached & (unreached - 1'b1)) != '0) ?
        (unreached & ~(unreached - 1'b1)) : '0;
    returning_bank = bank_returning[1];
  end

  // overdue holders
  // A holder is overdue once its bank has been READY for 2 N_sc + 256 cycles
  // before this one in which the data input was idle, with no vector at the
  // head of its slice and no packet open. The queue keeps the age of each
  // bank, which must count those cycles and saturate, and sets a bank's
  // overdue flag from the age and the holder of the cycle before. The rules
  // below take the flags. We take the open packet from the queue, because
  // the induction that proves these does not close over our record, and
  // a_open_follows holds the queue's open flags to the record.
  localparam int unsigned LATE = 256;

  logic                  data_idle;
  logic [1:0][AGE_W-1:0] late_age;
  logic [1:0]            age_held;
  logic [1:0][AGE_W-1:0] age_1q;
  logic [1:0][AGE_W-1:0] late_1q;
  logic [1:0]            held_1q;
  logic [1:0]            held_2q;
  logic [1:0][AGE_W-1:0] late_2q;
  logic [1:0]            ready_1q;
  logic [1:0]            overdue_1q;
  logic                  idle_1q;
  logic [1:0]            overdue_wrong;
  logic [1:0]            overdue_lost;
  logic [1:0]            busy_counted;

  assign data_idle = !data_head_valid && !open_any;

  always_comb begin
    late_age = '0;
    age_held = '0;
    for (int s = 0; s < DEPTH; s++) begin
      if (valid_q[s] && entry_q[s][HAS_BANK_BIT] && !entry_q[s][CHAN_DONE_BIT]) begin
        late_age[entry_q[s][BANK_BIT]] = AGE_W'({queued[s].n_sc, 1'b0}) + AGE_W'(LATE);
        age_held[entry_q[s][BANK_BIT]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_1q     <= '0;
      late_1q    <= '0;
      held_1q    <= '0;
      held_2q    <= '0;
      late_2q    <= '0;
      ready_1q   <= '0;
      overdue_1q <= '0;
      idle_1q    <= 1'b0;
    end else begin
      age_1q     <= age_q;
      late_1q    <= late_age;
      held_1q    <= age_held;
      held_2q    <= held_1q;
      late_2q    <= late_1q;
      ready_1q   <= bank_ready;
      overdue_1q <= overdue_q;
      idle_1q    <= data_idle;
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic [AGE_W-1:0] age_due;
      age_due = !ready_1q[b] ? '0 :
          (!idle_1q || age_1q[b] == '1) ? age_1q[b] : age_1q[b] + 1'b1;
      overdue_wrong[b] = (age_q[b] != age_due) ||
          (held_1q[b] && (overdue_q[b] != (ready_1q[b] && age_q[b] >= late_1q[b])));
      overdue_lost[b] = overdue_1q[b] && ready_1q[b] && !overdue_q[b] &&
          held_2q[b] && held_1q[b] && (late_1q[b] == late_2q[b]);
      busy_counted[b] = ready_1q[b] && !idle_1q && (age_q[b] != age_1q[b]);
    end
  end

  a_overdue :
  assert property (@(posedge clk) disable iff (!rst_n) overdue_wrong == '0);

  // Once set, the flag stays while the bank is READY for the same holder. We
  // take a holder with the same late time for the same one, because the
  // induction does not know that a READY bank keeps its holder, and a claim
  // of a READY bank is ruled out by the ingest's and the memory's guarantees.
  a_overdue_kept :
  assert property (@(posedge clk) disable iff (!rst_n) overdue_lost == '0);

  // a busy cycle does not advance the age
  a_age_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy_counted == '0);

  logic [DEPTH-1:0] overdue;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      overdue[s] = holder[s] && overdue_q[shadow_q[s].bank];
    end
  end

  // The give-up: a start beat waits for a bank while both banks are READY
  // for two keepers that the data side has reached neither of, and the
  // earlier one is overdue. The earlier one's channel is given up.
  logic             wait_unreached;
  logic             give_up_due;
  logic [DEPTH-1:0] give_up;
  logic [      1:0] overdue_unreached_bank;

  assign wait_unreached = chan_bank_wait && ((holder & reached) == '0);
  assign give_up_due    = wait_unreached && ((earlier_unreached & overdue) != '0) &&
      (&bank_ready);
  assign give_up        = give_up_due ? earlier_unreached : '0;

  always_comb begin
    overdue_unreached_bank = '0;
    for (int s = 0; s < DEPTH; s++) begin
      if (earlier_unreached[s] && overdue[s]) begin
        overdue_unreached_bank[shadow_q[s].bank] = 1'b1;
      end
    end
  end

  // PACKET_SKIPPED
  // Every skip, eviction and give-up owes one event. One is raised at every
  // edge while any is owed, those of departed descriptors first in the order
  // they left, then those of queued ones nearest the head.
  typedef struct packed {
    logic [BB_PKT_W-1:0] pkt_id;
    logic [2:0]          skips;
  } departed_t;

  logic      [DEPTH-1:0] departed_valid_q;
  departed_t [DEPTH-1:0] departed_q;
  logic      [DEPTH-1:0] departed_valid_next;
  departed_t [DEPTH-1:0] departed_next;
  logic                  departed_lost;
  logic      [DEPTH-1:0] skip_raised;
  logic                  skip_due;
  logic [BB_PKT_W-1:0]   skip_pkt;

  always_comb begin
    skip_due = departed_valid_q[0];
    skip_pkt = departed_q[0].pkt_id;
    skip_raised = '0;
    if (!departed_valid_q[0]) begin
      for (int s = DEPTH - 1; s >= 0; s--) begin
        if (shadow_valid_q[s] && shadow_q[s].skips != '0) begin
          skip_raised    = '0;
          skip_raised[s] = 1'b1;
          skip_due       = 1'b1;
          skip_pkt       = shadow_q[s].desc.pkt_id;
        end
      end
    end
  end

  // what each side does to each entry in this cycle
  logic [DEPTH-1:0] reached_twice;
  logic [DEPTH-1:0] left_early;
  logic [DEPTH-1:0] release_match;
  logic [DEPTH-1:0] release_due;
  logic [DEPTH-1:0] stale;
  logic [DEPTH-1:0] data_done_upd;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      logic chan_hit_here;
      logic data_hit_here;
      logic chan_reach;
      logic data_reach;
      chan_hit_here = chan_hit && (chan_idx == IDX_W'(s));
      data_hit_here = data_hit && (data_idx == IDX_W'(s));
      chan_reach = chan_take && (chan_skip[s] || chan_hit_here);
      data_reach = data_take && (data_skip[s] || data_hit_here);
      release_due[s] = data_release && shadow_valid_q[s] && (shadow_q[s].finish_age == 2'd2);

      shadow_upd[s] = shadow_q[s];
      if (chan_reach) begin
        shadow_upd[s].chan_seen = 1'b1;
      end
      if (chan_take && (chan_skip[s] || (chan_hit_here && chan_take_drop))) begin
        shadow_upd[s].chan_done = 1'b1;
        shadow_upd[s].chan_lost = 1'b1;
      end
      if (chan_take && chan_hit_here && !chan_take_drop) begin
        shadow_upd[s].bank_held = 1'b1;
        shadow_upd[s].bank      = chan_take_bank;
      end
      if (give_up[s]) begin
        shadow_upd[s].given_up = 1'b1;
      end
      if (shadow_q[s].bank_held && bank_release[shadow_q[s].bank]) begin
        shadow_upd[s].bank_held = 1'b0;
        shadow_upd[s].chan_done = 1'b1;
        if (shadow_q[s].given_up) begin
          shadow_upd[s].chan_lost = 1'b1;
        end
      end
      if (data_reach) begin
        shadow_upd[s].data_seen = 1'b1;
      end
      if (data_take && (data_skip[s] || (data_hit_here && data_finish))) begin
        shadow_upd[s].data_done = 1'b1;
      end
      if (data_take && data_skip[s]) begin
        shadow_upd[s].data_released = 1'b1;
      end
      if (data_take && data_hit_here && !data_finish) begin
        shadow_upd[s].data_open = 1'b1;
      end
      if (!data_take && data_finish && shadow_q[s].data_open) begin
        shadow_upd[s].data_open = 1'b0;
        shadow_upd[s].data_done = 1'b1;
      end
      if (release_due[s]) begin
        shadow_upd[s].data_released = 1'b1;
      end
      shadow_upd[s].skips = shadow_q[s].skips - 3'(skip_raised[s]) +
          3'(chan_take && chan_before[s]) + 3'(data_take && data_before[s]) + 3'(give_up[s]);
      if (shadow_q[s].finish_age != 2'd0 && shadow_q[s].finish_age != 2'd3) begin
        shadow_upd[s].finish_age = shadow_q[s].finish_age + 2'd1;
      end
      if ((data_take && data_hit_here && data_finish) ||
          (!data_take && data_finish && shadow_q[s].data_open)) begin
        shadow_upd[s].finish_age = 2'd1;
      end

      reached_twice[s] = shadow_valid_q[s] && ((chan_reach && shadow_q[s].chan_seen)
          || (data_reach && shadow_q[s].data_seen));
      left_early[s] = shadow_valid_q[s] && leave[s] && !evict[s]
          && !(shadow_upd[s].chan_done && shadow_upd[s].data_done);
      stale[s] = shadow_valid_q[s] && !(shadow_upd[s].chan_done && shadow_upd[s].data_done)
          && !shadow_upd[s].bank_held && !shadow_upd[s].data_open && !open_waits_on[s]
          && (shadow_upd[s].data_done || shadow_upd[s].chan_lost
          || (entry_upd[s][MISSED_BIT] && !shadow_upd[s].chan_seen && !start_waits_on[s]));
      release_match[s] = valid_q[s] && (entry_q[s][FLAG_W+:TAG_W] == data_release_tag)
          && entry_q[s][DATA_DONE_BIT] && !entry_q[s][DATA_RELEASED_BIT];
      data_done_upd[s] = shadow_upd[s].data_done;
    end
  end

  always_comb begin
    int unsigned kept;
    shadow_next = '0;
    shadow_valid_next = '0;
    kept = 0;
    for (int s = 0; s < DEPTH; s++) begin
      if (shadow_valid_q[s] && !leave[s]) begin
        shadow_next[kept] = shadow_upd[s];
        shadow_valid_next[kept] = 1'b1;
        kept++;
      end
    end
    if (push_taken && kept < DEPTH) begin
      shadow_next[kept] = '0;
      shadow_next[kept].desc = desc;
      shadow_valid_next[kept] = 1'b1;
    end
  end

  always_comb begin
    evicted_next = evicted_q & ~bank_release;
    for (int s = 0; s < DEPTH; s++) begin
      if (evict[s] && shadow_valid_q[s] && shadow_upd[s].bank_held) begin
        evicted_next[shadow_upd[s].bank] = 1'b1;
      end
    end
  end

  // departed descriptors with skips still owed, the eviction's among them
  always_comb begin
    int unsigned kept;
    departed_next = '0;
    departed_valid_next = '0;
    departed_lost = 1'b0;
    kept = 0;
    for (int g = 0; g < DEPTH; g++) begin
      departed_t record;
      record = departed_q[g];
      if (g == 0) begin
        record.skips = departed_q[g].skips - 3'd1;
      end
      if (departed_valid_q[g] && record.skips != '0) begin
        departed_next[kept] = record;
        departed_valid_next[kept] = 1'b1;
        kept++;
      end
    end
    for (int s = 0; s < DEPTH; s++) begin
      logic [2:0] owed;
      owed = shadow_upd[s].skips + 3'(evict[s]);
      if (shadow_valid_q[s] && leave[s] && owed != '0) begin
        if (kept < DEPTH) begin
          departed_next[kept] = '{pkt_id: shadow_q[s].desc.pkt_id, skips: owed};
          departed_valid_next[kept] = 1'b1;
        end else begin
          departed_lost = 1'b1;
        end
        kept++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q   <= '0;
      shadow_q         <= '0;
      evicted_q        <= '0;
      departed_valid_q <= '0;
      departed_q       <= '0;
    end else begin
      shadow_valid_q   <= shadow_valid_next;
      shadow_q         <= shadow_next;
      evicted_q        <= evicted_next;
      departed_valid_q <= departed_valid_next;
      departed_q       <= departed_next;
    end
  end

  logic [DEPTH-1:0] desc_differs;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      desc_differs[s] = shadow_valid_q[s] && (queued[s] != shadow_q[s].desc);
    end
  end

  // A push that is taken goes behind the older entries, and every entry keeps
  // its descriptor.
  a_entries_follow :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q == shadow_valid_q
                   && desc_differs == '0);

  // the queue's open flags follow our record
  logic [DEPTH-1:0] open_differs;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      open_differs[s] = shadow_valid_q[s] && (shadow_q[s].data_open != entry_q[s][DATA_OPEN_BIT]);
    end
  end

  a_open_follows :
  assert property (@(posedge clk) disable iff (!rst_n) open_differs == '0);

  // each side reaches a descriptor once, by a take or a skip
  a_reach_once :
  assert property (@(posedge clk) disable iff (!rst_n) reached_twice == '0);

  // an entry leaves only once both sides are done with it, or by eviction
  a_leave_when_done :
  assert property (@(posedge clk) disable iff (!rst_n) left_early == '0);

  // A valid push into a full queue evicts the oldest stale entry. With none,
  // a queue full of two holders that the data side has not reached, both
  // READY and the earlier one overdue, evicts the earlier one. Nothing else
  // evicts. Holders count with the claims and releases of the push's edge
  // applied.
  logic [DEPTH-1:0] stale_oldest;
  logic [DEPTH-1:0] holder_upd;
  logic [DEPTH-1:0] holder_evict;
  logic [DEPTH-1:0] evict_due;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      holder_upd[s] = shadow_valid_q[s] && shadow_upd[s].bank_held;
    end
  end

  assign stale_oldest = stale & ~(stale - 1'b1);
  assign holder_evict = ((holder_upd & ~reached) == '1 && (&bank_ready) && overdue[0]) ?
      DEPTH'(1) : '0;
  assign evict_due    = (stale != '0) ? stale_oldest : holder_evict;

  a_evict_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
                   evict == '0 || (push_full && evict == evict_due));

  // While every push since reset came at least two cycles after the last, as
  // APB makes them, a valid push into a full queue with a stale entry is always
  // taken. With pushes in consecutive cycles the departed list can fill, and
  // the queue then refuses the push.
  logic push_1q;
  logic push_spaced_q;
  logic push_spaced;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_1q       <= 1'b0;
      push_spaced_q <= 1'b1;
    end else begin
      push_1q       <= desc_push;
      push_spaced_q <= push_spaced;
    end
  end

  assign push_spaced = push_spaced_q && !(push_1q && desc_push);

  a_evict_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !push_spaced || evict == (push_full ? evict_due : '0));

  // no eviction takes the entry that a waiting opening vector matches, nor
  // one whose data is not finished that a waiting start beat matches
  a_evict_keeps_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (evict & (open_waits_on | (start_waits_on & ~data_done_upd))) == '0);

  // an evicted holder is the earlier, overdue one of two that the data side
  // has not reached
  a_evict_overdue_holder :
  assert property (@(posedge clk) disable iff (!rst_n) (evict & holder_upd & ~holder_evict) == '0);

  // a data release names at most one entry
  a_release_single :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !data_release || (release_match & (release_match - 1'b1)) == '0);

  // A release lands on the entry finished two cycles before, if it is still
  // queued, and on no other, even when a later push took a freed tag.
  a_release_own :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (data_release ? release_match : '0) == release_due);

  // bank_data_done
  // A bank is asked back once its holder's data is released, once its holder
  // is given up, and from the eviction of its holder, until its release.
  logic [1:0] done_due;
  logic [1:0] done_released;
  logic [1:0] done_1q;
  logic [1:0] release_1q;
  logic [1:0] overdue_unreached_bank_1q;
  logic [1:0] give_up_bank;
  logic [1:0] give_up_bank_1q;

  always_comb begin
    done_due = evicted_q;
    done_released = '0;
    give_up_bank = '0;
    for (int s = 0; s < DEPTH; s++) begin
      if (give_up[s]) begin
        give_up_bank[shadow_q[s].bank] = 1'b1;
      end
      if (holder[s] && (shadow_q[s].data_released || shadow_q[s].given_up)) begin
        done_due[shadow_q[s].bank] = 1'b1;
      end
      if (holder[s] && shadow_q[s].data_released) begin
        done_released[shadow_q[s].bank] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_1q                   <= '0;
      release_1q                <= '0;
      overdue_unreached_bank_1q <= '0;
      give_up_bank_1q           <= '0;
    end else begin
      done_1q                   <= bank_data_done;
      release_1q                <= bank_release;
      overdue_unreached_bank_1q <= overdue_unreached_bank;
      give_up_bank_1q           <= give_up_bank;
    end
  end

  a_bank_done :
  assert property (@(posedge clk) disable iff (!rst_n) bank_data_done == done_due);

  // held until the release
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (done_1q & ~release_1q & ~bank_data_done) == '0);

  // the given-up keeper's bank is asked back in the cycle after the give-up
  a_give_up_done :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (give_up_bank_1q & ~bank_data_done) == '0);

  // A bank whose holder's data is not released is asked back only after its
  // holder was the earlier of two that the data side had not reached, with
  // its data overdue, or was evicted.
  a_ask_overdue_holder :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_data_done & ~done_1q &
                   ~done_released & ~overdue_unreached_bank_1q & ~evicted_q) == '0);

  // The later of two keepers is neither given up nor evicted while the
  // earlier one keeps its bank.
  logic [DEPTH-1:0] given_up_now;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      given_up_now[s] = valid_q[s] && entry_upd[s][GIVEN_UP_BIT] && !entry_q[s][GIVEN_UP_BIT];
    end
  end

  a_later_keeper_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (later_keeper & (given_up_now | evict)) == '0);

  // the vectors of a packet whose channel was given up find no bank
  logic [DEPTH-1:0] given_up;
  logic [DEPTH-1:0] open_given_up;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      given_up[s] = shadow_valid_q[s] && shadow_q[s].given_up;
      open_given_up[s] = given_up[s] && shadow_q[s].data_open;
    end
  end

  a_give_up_no_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(data_hit && (data_first & given_up) != '0 && data_hit_has_bank) &&
                   !(open_given_up != '0 && data_open_has_bank));

  // A start beat that gives up a bank, or waits while the data side has
  // reached neither holder and a READY bank is on its way back, waits at most
  // three cycles in all: the request, the release and the edge at which the
  // bank is FREE. The proof needs the channel memory's release, so only the
  // tasks that model it keep this one.
  logic       wait_ready;
  logic [1:0] wait_ready_q;

  assign wait_ready = give_up_due ||
      (wait_unreached && bank_returning != '0 && bank_ready[returning_bank]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_ready_q <= '0;
    end else if (!wait_ready) begin
      wait_ready_q <= '0;
    end else if (wait_ready_q != 2'd3) begin
      wait_ready_q <= wait_ready_q + 2'd1;
    end
  end

  a_give_up_progress :
  assert property (@(posedge clk) disable iff (!rst_n) !(wait_ready && wait_ready_q == 2'd3));

  // PACKET_SKIPPED is raised in the order it is owed, and none owed is lost.
  // The check also holds our record, with the skips owed by queued and
  // departed descriptors, to the queue's own flags. The prover takes every
  // assertion alone and does not close the order without these, so they are
  // one assertion.
  logic      [DEPTH-1:0] record_differs;
  logic      [DEPTH-1:0] flagged_valid;
  departed_t [DEPTH-1:0] flagged;

  always_comb begin
    int unsigned kept;
    kept = 0;
    flagged = '0;
    flagged_valid = '0;
    for (int s = 0; s < DEPTH; s++) begin
      logic held;
      held = entry_q[s][HAS_BANK_BIT] && !entry_q[s][CHAN_DONE_BIT];
      record_differs[s] = shadow_valid_q[s] && ((queued[s].pkt_id != shadow_q[s].desc.pkt_id) ||
          (shadow_q[s].chan_seen != entry_q[s][CHAN_TAKEN_BIT]) ||
          (shadow_q[s].chan_done != entry_q[s][CHAN_DONE_BIT]) ||
          (shadow_q[s].given_up != entry_q[s][GIVEN_UP_BIT]) ||
          (shadow_q[s].bank_held != held) ||
          (held && (shadow_q[s].bank != entry_q[s][BANK_BIT])) ||
          (shadow_q[s].data_seen != entry_q[s][DATA_TAKEN_BIT]) ||
          (shadow_q[s].skips != 3'(entry_q[s][SKIP_CHAN_BIT]) + 3'(entry_q[s][SKIP_DATA_BIT])));
    end
    for (int g = 0; g < DEPTH; g++) begin
      logic [2:0] owed;
      owed = 3'(gone_q[g][GONE_CHAN_BIT]) + 3'(gone_q[g][GONE_DATA_BIT]) +
          3'(gone_q[g][GONE_EVICT_BIT]);
      if (gone_valid_q[g] && owed != '0) begin
        flagged[kept] = '{pkt_id: gone_q[g][GONE_FLAG_W+:BB_PKT_W], skips: owed};
        flagged_valid[kept] = 1'b1;
        kept++;
      end
    end
  end

  a_skip_order :
  assert property (@(posedge clk) disable iff (!rst_n) ev_packet_skipped == skip_due &&
                   (!skip_due || ev_skipped_pkt == skip_pkt) && !departed_lost &&
                   valid_q == shadow_valid_q && record_differs == '0 &&
                   flagged_valid == departed_valid_q && flagged == departed_q);

  // prior_ahead_hit
  // An a-priori beat is ahead of the data side when an entry of its packet is
  // one the data side has not reached. The entries that an opening vector at
  // the join skips count as reached there. A beat of the opening vector's own
  // packet is ordered by symbol and subcarrier, so prior_ahead_hit does not
  // matter for it.
  logic [DEPTH-1:0] prior_match;
  logic [DEPTH-1:0] prior_skipped;
  logic             prior_own;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      prior_match[s] = shadow_valid_q[s] && !shadow_q[s].data_seen &&
          (shadow_q[s].desc.pkt_id == prior_probe_id);
    end
  end

  assign prior_skipped = (data_probe_open || data_take) ? data_before : '0;
  assign prior_own     = (data_probe_open || data_take) && (prior_probe_id == data_probe_id);

  // never for a packet whose unreached entries the opening vector skips
  a_prior_skipped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !prior_ahead_hit || (prior_match & ~prior_skipped) != '0);

  a_prior_later :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prior_ahead_hit || prior_own || (prior_match & ~prior_skipped) == '0);

  // What the ingest guarantees. The proof of the queue alone assumes these,
  // and every top-level simulation and the proof of the reduced top check them.
  logic             finish_1q;
  logic             finish_2q;
  logic [TAG_W-1:0] finish_tag_1q;
  logic [TAG_W-1:0] finish_tag_2q;
  logic [      1:0] bank_held;
  logic [DEPTH-1:0] data_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_1q <= 1'b0;
      finish_2q <= 1'b0;
    end else begin
      finish_1q <= data_finish;
      finish_2q <= finish_1q;
    end
  end

  always_ff @(posedge clk) begin
    finish_tag_1q <= data_take ? data_hit_tag : data_open_tag;
    finish_tag_2q <= finish_tag_1q;
  end

  always_comb begin
    bank_held = '0;
    for (int s = 0; s < DEPTH; s++) begin
      if (valid_q[s] && entry_q[s][HAS_BANK_BIT] && !entry_q[s][CHAN_DONE_BIT]) begin
        bank_held[entry_q[s][BANK_BIT]] = 1'b1;
      end
      data_done_q[s] = shadow_q[s].data_done;
    end
  end

  // the data side opens a packet only while none is open
  a_ingest_take_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !data_take || !open_any);

  // an opening vector waits only while no packet is open, and is at the join
  // in the cycle of its take
  a_ingest_open_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !data_probe_open || !open_any);

  a_ingest_take_open :
  assert property (@(posedge clk) disable iff (!rst_n) !data_take || data_probe_open);

  // the release of a finished packet follows two cycles later with its tag
  a_ingest_release :
  assert property (@(posedge clk) disable iff (!rst_n) data_release == finish_2q
                   && (!data_release || data_release_tag == finish_tag_2q));

  // a bank is claimed only once its holder releases it
  a_ingest_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(chan_take && chan_hit && !chan_take_drop)
                   || !bank_held[chan_take_bank] || bank_release[chan_take_bank]);

  // A start beat waits for a bank only on a hit whose data is not finished,
  // with both banks held or asked back after an eviction, and is not taken
  // while it waits.
  a_ingest_bank_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !chan_bank_wait ||
                   (chan_probe_start && !chan_take && (chan_first & ~data_done_q) != '0 &&
                   bank_busy == 2'b11));

  // The channel memory releases a bank only in the cycle after it was asked,
  // and shows a bank READY only while an entry holds it or an eviction
  // handed it back, never in the cycle after its release.
  a_mem_release_asked :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_release & ~(done_1q & ~release_1q)) == '0);

  a_mem_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (bank_ready & (~bank_busy | release_1q)) == '0);

endmodule
