// Descriptor queue
//
// Holds up to CFG.desc_depth packet descriptors in push order, each with the
// progress of the channel side and of the data side. Each side looks up the
// first descriptor it has not reached whose packet id matches its start beat,
// and the descriptors in between are skipped. An entry leaves when both sides
// are done with it, which can happen out of order, so the array is compacted
// every cycle and the data side names its entry by a tag that moves with it.
// A push takes the lowest tag that no live entry holds, so tags never repeat.
// An entry that leaves with a PACKET_SKIPPED or DEADLINE_MISS still to raise
// hands it to a short list of departed descriptors, whose events go first.
// A valid push into a full queue evicts the oldest stale entry, one that holds
// no bank, has no data open and can no longer be detected, and takes its place.
// A start beat that waits for a bank while the data side has reached neither
// bank holder gives up the channel of the earlier one once its data is
// overdue, and its bank then goes back as if its data were done. In a queue
// of two the earlier, overdue holder is evicted instead when a push finds no
// stale entry.
module bb_desc_queue #(
    parameter bb_pkg::bb_cfg_t CFG = bb_pkg::BB_CFG_PRODUCT,
    parameter type desc_t = bb_pkg::bb_desc_t,
    localparam int unsigned DEPTH = CFG.desc_depth,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned TAG_W = $clog2(2 * DEPTH),
    localparam int unsigned PKT_W = bb_pkg::BB_PKT_W
) (
    input logic clk,
    // the assertions use rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // register block
    input  logic                          desc_push,
    input  desc_t                         desc,
    output logic  [          COUNT_W-1:0] queue_count,
    input  logic  [bb_pkg::BB_TIME_W-1:0] time_base,

    // channel side
    input  logic  [PKT_W-1:0] chan_probe_id,
    output logic              chan_ahead,
    output logic              chan_hit,
    output desc_t             chan_hit_desc,
    output logic              chan_hit_data_done,
    input  logic              chan_take,
    input  logic              chan_take_drop,
    input  logic              chan_take_bank,
    input  logic              chan_probe_start,
    input  logic              chan_bank_wait,

    // data side
    input  logic  [PKT_W-1:0] data_probe_id,
    output logic              data_ahead,
    output logic              data_hit,
    output desc_t             data_hit_desc,
    output logic              data_hit_has_bank,
    output logic              data_hit_bank,
    output logic  [TAG_W-1:0] data_hit_tag,
    input  logic              data_take,
    output logic              data_open_has_bank,
    output logic              data_open_bank,
    output logic  [TAG_W-1:0] data_open_tag,
    input  logic              data_finish,
    input  logic              data_release,
    input  logic  [TAG_W-1:0] data_release_tag,
    input  logic              data_probe_open,
    input  logic              data_head_valid,

    // a-priori side
    input  logic [PKT_W-1:0] prior_probe_id,
    output logic             prior_ahead_hit,

    // channel memory
    input  logic [1:0] bank_ready,
    input  logic [1:0] bank_release,
    output logic [1:0] bank_data_done,

    // events
    output logic             ev_deadline_miss,
    output logic [PKT_W-1:0] ev_deadline_pkt,
    output logic             ev_packet_skipped,
    output logic [PKT_W-1:0] ev_skipped_pkt,
    output logic             ev_queue_overflow,
    output logic             ev_desc_invalid,
    output logic [PKT_W-1:0] ev_push_pkt
);

  import bb_pkg::*;

  localparam int unsigned HALF_W = BB_TIME_W / 2;
  localparam int unsigned IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned GONE = DEPTH;
  localparam int unsigned AGE_W = BB_NSC_W + 2;

  typedef struct packed {
    desc_t            desc;
    logic [TAG_W-1:0] tag;
    logic             given_up;
    logic             chan_taken;
    logic             chan_done;
    logic             data_taken;
    logic             data_open;
    logic             data_done;
    logic             data_released;
    logic             has_bank;
    logic             bank;
    logic             skip_chan_pend;
    logic             skip_data_pend;
    logic             miss_pend;
    logic             missed;
    // deadline compare, one cycle behind
    logic             cmp_valid;
    logic             cmp_hi_gt;
    logic             cmp_hi_eq;
    logic             cmp_lo_ge;
    logic             cmp_unready;
  } entry_t;

  entry_t [DEPTH-1:0] entry_q;
  logic [DEPTH-1:0] valid_q;
  logic [COUNT_W-1:0] count_q;

  entry_t [DEPTH-1:0] entry_upd;
  entry_t [DEPTH-1:0] entry_next;
  logic [DEPTH-1:0] valid_next;
  logic [COUNT_W-1:0] count_next;
  logic [DEPTH-1:0] leave;

  // push checks
  logic desc_bad;
  logic queue_full;
  logic push_ok;
  logic evict_ok;

  always_comb begin
    desc_bad = (desc.n_sc == '0) || (desc.n_sc > BB_NSC_W'(CFG.subcarriers)) ||
        (desc.n_sym == '0) || (desc.n_streams == '0) || (desc.n_streams > 3'(BB_STREAMS)) ||
        ((desc.n_rx != BB_NRX_4) && (desc.n_rx != BB_NRX_8));
    for (int j = 0; j < BB_STREAMS; j++) begin
      if ((3'(j) < desc.n_streams) && (desc.mods[j] > BB_MOD_MAX)) begin
        desc_bad = 1'b1;
      end
    end
  end

  assign queue_full = (count_q == COUNT_W'(DEPTH));
  assign push_ok = desc_push && !desc_bad && (!queue_full || evict_ok);

  assign ev_queue_overflow = desc_push && queue_full && !evict_ok;
  assign ev_desc_invalid = desc_push && desc_bad;
  assign ev_push_pkt = desc.pkt_id;

  // channel side lookup
  logic [DEPTH-1:0] chan_cand;
  logic [DEPTH-1:0] chan_match;
  logic [DEPTH-1:0] chan_skip;
  logic [IDX_W-1:0] chan_idx;

  always_comb begin
    chan_hit  = 1'b0;
    chan_idx  = '0;
    chan_skip = '0;
    for (int s = 0; s < DEPTH; s++) begin
      chan_cand[s]  = valid_q[s] && !entry_q[s].chan_taken;
      chan_match[s] = chan_cand[s] && (entry_q[s].desc.pkt_id == chan_probe_id);
    end
    for (int s = DEPTH - 1; s >= 0; s--) begin
      if (chan_match[s]) begin
        chan_hit = 1'b1;
        chan_idx = IDX_W'(s);
      end
    end
    for (int s = 0; s < DEPTH; s++) begin
      chan_skip[s] = chan_cand[s] && (IDX_W'(s) < chan_idx);
    end
  end

  assign chan_ahead = |chan_cand;
  assign chan_hit_desc = entry_q[chan_idx].desc;
  assign chan_hit_data_done = entry_q[chan_idx].data_done;

  // data side lookup
  logic [DEPTH-1:0] data_cand;
  logic [DEPTH-1:0] data_match;
  logic [DEPTH-1:0] data_skip;
  logic [IDX_W-1:0] data_idx;
  logic [IDX_W-1:0] open_idx;
  logic             open_any;

  always_comb begin
    data_hit  = 1'b0;
    data_idx  = '0;
    data_skip = '0;
    open_any  = 1'b0;
    open_idx  = '0;
    for (int s = 0; s < DEPTH; s++) begin
      data_cand[s]  = valid_q[s] && !entry_q[s].data_taken;
      data_match[s] = data_cand[s] && (entry_q[s].desc.pkt_id == data_probe_id);
    end
    for (int s = DEPTH - 1; s >= 0; s--) begin
      if (data_match[s]) begin
        data_hit = 1'b1;
        data_idx = IDX_W'(s);
      end
      if (valid_q[s] && entry_q[s].data_open) begin
        open_any = 1'b1;
        open_idx = IDX_W'(s);
      end
    end
    for (int s = 0; s < DEPTH; s++) begin
      data_skip[s] = data_cand[s] && (IDX_W'(s) < data_idx);
    end
  end

  // A given-up entry shows no bank to the data side, although its bank is
  // not yet FREE, so that its vectors are not ready from the give-up on.
  assign data_ahead = |data_cand;
  assign data_hit_desc = entry_q[data_idx].desc;
  assign data_hit_has_bank = entry_q[data_idx].has_bank && !entry_q[data_idx].given_up;
  assign data_hit_bank = entry_q[data_idx].bank;
  assign data_hit_tag = entry_q[data_idx].tag;
  assign data_open_has_bank = open_any && entry_q[open_idx].has_bank && !entry_q[open_idx].given_up;
  assign data_open_bank = entry_q[open_idx].bank;
  assign data_open_tag = entry_q[open_idx].tag;

  // entries reached by the data side, and entries matched by waiting beats
  // An opening vector at the join reaches its match and everything ahead of
  // it, also while it waits for the enable or an a-priori beat.
  // A vector taken at this edge no longer waits, so its finish at the edge
  // counts for the staleness of a push at the same edge.
  logic [DEPTH-1:0] data_reached;
  logic [DEPTH-1:0] open_waiting;
  logic [DEPTH-1:0] start_waiting;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      data_reached[s] = entry_q[s].data_taken ||
          (data_probe_open && data_hit && (IDX_W'(s) <= data_idx));
      open_waiting[s] = data_probe_open && !data_take && data_hit && (data_idx == IDX_W'(s));
      start_waiting[s] = chan_probe_start && chan_hit && (chan_idx == IDX_W'(s));
    end
  end

  // a-priori beat of a packet the data side has not reached
  // The descriptors that a waiting opening vector skips are finished at its
  // join, so their beats are older and must not count here.
  logic [DEPTH-1:0] prior_match;

  always_comb begin
    prior_ahead_hit = 1'b0;
    for (int s = 0; s < DEPTH; s++) begin
      prior_match[s] = data_cand[s] && (entry_q[s].desc.pkt_id == prior_probe_id);
      if (prior_match[s] && !(data_probe_open && data_skip[s])) begin
        prior_ahead_hit = 1'b1;
      end
    end
  end

  // data overdue per bank
  // A bank's packet is overdue once the bank has been READY for 2 N_sc +
  // BB_DATA_LATE cycles, which is later than a source that keeps to the QR
  // bound ever sends the first vector. Only cycles with the data input idle
  // count, so a packet whose data queues behind a late packet's data does
  // not become overdue meanwhile. The age counts the cycles before this one,
  // and the compare is registered off the path to the give-up.
  logic [1:0][AGE_W-1:0] age_q;
  logic [1:0][AGE_W-1:0] late_at;
  logic [1:0]            overdue_q;
  logic                  data_idle;

  assign data_idle = !data_head_valid && !open_any;

  always_comb begin
    late_at = '0;
    for (int s = 0; s < DEPTH; s++) begin
      if (valid_q[s] && entry_q[s].has_bank && !entry_q[s].chan_done) begin
        late_at[entry_q[s].bank] = {1'b0, entry_q[s].desc.n_sc, 1'b0} + AGE_W'(BB_DATA_LATE);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q     <= '0;
      overdue_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (!bank_ready[b]) begin
          age_q[b] <= '0;
        end else if (data_idle && !(&age_q[b])) begin
          age_q[b] <= age_q[b] + 1'b1;
        end
        overdue_q[b] <= bank_ready[b] &&
            ({1'b0, age_q[b]} + {{AGE_W{1'b0}}, data_idle} >= {1'b0, late_at[b]});
      end
    end
  end

  // bank give-up
  // An entry keeps its bank while it holds it and has not been given up. The
  // older keeper is given up once its data is overdue, because the packet
  // behind it may have become READY only now, with its data still on time.
  // The given-up entry leaves the keepers at once, so a start beat that goes
  // on waiting for the bank gives up no second one.
  logic [DEPTH-1:0] keeps;
  logic [DEPTH-1:0] keep_first;
  logic [DEPTH-1:0] give_up;
  logic             first_overdue;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      keeps[s] = valid_q[s] && entry_q[s].has_bank && !entry_q[s].chan_done && !entry_q[s].given_up;
    end
    keep_first = keeps & ~(keeps - 1'b1);
    first_overdue = 1'b0;
    for (int s = 0; s < DEPTH; s++) begin
      if (keep_first[s]) begin
        first_overdue = overdue_q[entry_q[s].bank];
      end
    end
    give_up = '0;
    if (chan_bank_wait && ($countones(keeps) == 2) && (&bank_ready) && first_overdue &&
        ((keep_first & data_reached) == '0)) begin
      give_up = keep_first;
    end
  end

  // banks whose data side is done, or whose channel was given up
  logic [1:0] bank_returned;

  always_comb begin
    bank_data_done = bank_returned;
    for (int s = 0; s < DEPTH; s++) begin
      if (valid_q[s] && entry_q[s].has_bank && !entry_q[s].chan_done &&
          (entry_q[s].data_released || entry_q[s].given_up)) begin
        bank_data_done[entry_q[s].bank] = 1'b1;
      end
    end
  end

  // departed descriptors with events still to raise, oldest first
  typedef struct packed {
    logic [PKT_W-1:0] pkt_id;
    logic             skip_chan_pend;
    logic             skip_data_pend;
    logic             skip_evict_pend;
    logic             miss_pend;
  } gone_t;

  gone_t [GONE-1:0] gone_q;
  logic  [GONE-1:0] gone_valid_q;
  gone_t [GONE-1:0] gone_upd;
  logic  [GONE-1:0] gone_keep;
  gone_t [GONE-1:0] gone_next;
  logic  [GONE-1:0] gone_valid_next;

  // event emitters, one instance per cycle and code, departed records first
  logic [DEPTH-1:0] miss_sel;
  logic [DEPTH-1:0] skip_sel;
  logic [ GONE-1:0] gone_miss_sel;
  logic [ GONE-1:0] gone_skip_sel;

  always_comb begin
    miss_sel = '0;
    skip_sel = '0;
    gone_miss_sel = '0;
    gone_skip_sel = '0;
    ev_deadline_pkt = '0;
    ev_skipped_pkt = '0;
    for (int s = DEPTH - 1; s >= 0; s--) begin
      if (valid_q[s] && entry_q[s].miss_pend) begin
        miss_sel = '0;
        miss_sel[s] = 1'b1;
        ev_deadline_pkt = entry_q[s].desc.pkt_id;
      end
      if (valid_q[s] && (entry_q[s].skip_chan_pend || entry_q[s].skip_data_pend)) begin
        skip_sel = '0;
        skip_sel[s] = 1'b1;
        ev_skipped_pkt = entry_q[s].desc.pkt_id;
      end
    end
    for (int g = GONE - 1; g >= 0; g--) begin
      if (gone_valid_q[g] && gone_q[g].miss_pend) begin
        gone_miss_sel = '0;
        gone_miss_sel[g] = 1'b1;
        ev_deadline_pkt = gone_q[g].pkt_id;
      end
      if (gone_valid_q[g] &&
          (gone_q[g].skip_chan_pend || gone_q[g].skip_data_pend || gone_q[g].skip_evict_pend)) begin
        gone_skip_sel = '0;
        gone_skip_sel[g] = 1'b1;
        ev_skipped_pkt = gone_q[g].pkt_id;
      end
    end
    if (gone_miss_sel != '0) begin
      miss_sel = '0;
    end
    if (gone_skip_sel != '0) begin
      skip_sel = '0;
    end
  end

  assign ev_deadline_miss  = (miss_sel != '0) || (gone_miss_sel != '0);
  assign ev_packet_skipped = (skip_sel != '0) || (gone_skip_sel != '0);

  // per-entry update
  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      entry_upd[s] = entry_q[s];

      // channel side
      if (give_up[s]) begin
        entry_upd[s].given_up = 1'b1;
        entry_upd[s].skip_chan_pend = 1'b1;
      end
      if (chan_take && chan_skip[s]) begin
        entry_upd[s].chan_taken = 1'b1;
        entry_upd[s].chan_done = 1'b1;
        entry_upd[s].skip_chan_pend = 1'b1;
      end
      if (chan_take && chan_hit && (chan_idx == IDX_W'(s))) begin
        entry_upd[s].chan_taken = 1'b1;
        if (chan_take_drop) begin
          entry_upd[s].chan_done = 1'b1;
        end else begin
          entry_upd[s].has_bank = 1'b1;
          entry_upd[s].bank = chan_take_bank;
        end
      end
      // A given-up entry drops its bank at the release, so that it reads as
      // a packet whose channel was dropped.
      if (valid_q[s] && entry_q[s].has_bank && !entry_q[s].chan_done &&
          bank_release[entry_q[s].bank]) begin
        entry_upd[s].chan_done = 1'b1;
        if (entry_upd[s].given_up) begin
          entry_upd[s].has_bank = 1'b0;
        end
      end

      // data side
      if (data_take && data_skip[s]) begin
        entry_upd[s].data_taken = 1'b1;
        entry_upd[s].data_done = 1'b1;
        entry_upd[s].data_released = 1'b1;
        entry_upd[s].skip_data_pend = 1'b1;
      end
      if (data_take && data_hit && (data_idx == IDX_W'(s))) begin
        entry_upd[s].data_taken = 1'b1;
        entry_upd[s].data_open  = !data_finish;
        entry_upd[s].data_done  = data_finish;
      end
      if (!data_take && data_finish && entry_q[s].data_open) begin
        entry_upd[s].data_open = 1'b0;
        entry_upd[s].data_done = 1'b1;
      end
      if (data_release && entry_q[s].data_done && (entry_q[s].tag == data_release_tag)) begin
        entry_upd[s].data_released = 1'b1;
      end

      // deadline: compare now, raise next cycle
      entry_upd[s].cmp_valid = valid_q[s];
      entry_upd[s].cmp_hi_gt =
          time_base[BB_TIME_W-1:HALF_W] > entry_q[s].desc.deadline[BB_TIME_W-1:HALF_W];
      entry_upd[s].cmp_hi_eq =
          time_base[BB_TIME_W-1:HALF_W] == entry_q[s].desc.deadline[BB_TIME_W-1:HALF_W];
      entry_upd[s].cmp_lo_ge = time_base[HALF_W-1:0] >= entry_q[s].desc.deadline[HALF_W-1:0];
      // A given-up entry raises no miss, whether or not its bank was READY
      // at the deadline, because PACKET_SKIPPED already reports it.
      entry_upd[s].cmp_unready = !entry_q[s].given_up &&
          !(entry_q[s].has_bank && bank_ready[entry_q[s].bank]);
      if (entry_q[s].cmp_valid && entry_q[s].cmp_unready && !entry_q[s].missed &&
          (entry_q[s].cmp_hi_gt || (entry_q[s].cmp_hi_eq && entry_q[s].cmp_lo_ge))) begin
        entry_upd[s].missed = 1'b1;
        entry_upd[s].miss_pend = 1'b1;
      end

      // events issued this cycle
      if (miss_sel[s]) begin
        entry_upd[s].miss_pend = 1'b0;
      end
      if (skip_sel[s]) begin
        if (entry_q[s].skip_chan_pend) begin
          entry_upd[s].skip_chan_pend = 1'b0;
        end else begin
          entry_upd[s].skip_data_pend = 1'b0;
        end
      end
    end
  end

  // departed records after this cycle's events
  always_comb begin
    for (int g = 0; g < GONE; g++) begin
      gone_upd[g] = gone_q[g];
      if (gone_miss_sel[g]) begin
        gone_upd[g].miss_pend = 1'b0;
      end
      if (gone_skip_sel[g]) begin
        if (gone_q[g].skip_chan_pend) begin
          gone_upd[g].skip_chan_pend = 1'b0;
        end else if (gone_q[g].skip_data_pend) begin
          gone_upd[g].skip_data_pend = 1'b0;
        end else begin
          gone_upd[g].skip_evict_pend = 1'b0;
        end
      end
      gone_keep[g] = gone_valid_q[g] && (gone_upd[g].skip_chan_pend ||
          gone_upd[g].skip_data_pend || gone_upd[g].skip_evict_pend || gone_upd[g].miss_pend);
    end
  end

  // leave once both sides are done
  // An entry with an event still to raise leaves only while the departed
  // list has room for it. Otherwise it stays, and its event keeps its place.
  logic [DEPTH-1:0] done;
  logic [DEPTH-1:0] pending;
  logic [DEPTH-1:0] departs;
  logic             gone_room;

  always_comb begin
    int unsigned used;
    used = $countones(gone_keep);
    for (int s = 0; s < DEPTH; s++) begin
      done[s] = valid_q[s] && entry_upd[s].chan_done && entry_upd[s].data_done;
      pending[s] = entry_upd[s].skip_chan_pend || entry_upd[s].skip_data_pend ||
          entry_upd[s].miss_pend;
      departs[s] = done[s] && pending[s] && (used < GONE);
      used = used + int'(departs[s]);
    end
    gone_room = (used < GONE);
  end

  // eviction of the oldest stale entry
  // Staleness is judged after this edge's channel and data updates, so a start
  // beat that takes the entry now keeps it, and a finish now counts. An entry
  // that both sides are done with leaves anyway and is not evicted, so it gets
  // no extra skip. The evicted entry goes to the departed list with its own
  // skip, and if the list has no room the push is refused instead. With pushes
  // two cycles apart that never happens (a_evict_room).
  logic [DEPTH-1:0] bank_held;
  logic [DEPTH-1:0] stale;
  logic [DEPTH-1:0] evict_pick;
  logic [DEPTH-1:0] holder_pick;
  logic [DEPTH-1:0] evict_target;
  logic [DEPTH-1:0] evict;
  logic             evict_want;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      bank_held[s] = entry_upd[s].has_bank && !entry_upd[s].chan_done;
      stale[s] = valid_q[s] && !done[s] && !bank_held[s] && !entry_upd[s].data_open &&
          !open_waiting[s] && (entry_upd[s].data_done ||
          (entry_upd[s].chan_done && !entry_upd[s].has_bank) ||
          (entry_upd[s].missed && !entry_upd[s].chan_taken && !start_waiting[s]));
    end
    evict_pick = stale & ~(stale - 1'b1);
  end

  // eviction of the overdue bank holder, queue of two only
  // Two packets whose data the data side has not reached can fill such a
  // queue for good. The older one is evicted once its data is overdue, and
  // with its entry gone its bank is handed back here until the channel
  // memory releases it.
  if (CFG.desc_depth <= 2) begin : g_holder_evict
    logic       holders_full;
    logic       holder_taken;
    logic [1:0] returned_q;

    assign holders_full = desc_push && queue_full && !desc_bad && (stale == '0) && (DEPTH == 2) &&
        (&bank_held) && (&bank_ready) && overdue_q[entry_q[0].bank] && !data_reached[0];
    assign holder_pick = holders_full ? DEPTH'(1) : '0;
    assign holder_taken = (evict & holder_pick) != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        returned_q <= '0;
      end else begin
        for (int b = 0; b < 2; b++) begin
          if (holder_taken && (entry_upd[0].bank == 1'(b))) begin
            returned_q[b] <= 1'b1;
          end else if (bank_release[b]) begin
            returned_q[b] <= 1'b0;
          end
        end
      end
    end

    assign bank_returned = returned_q;

`ifndef SYNTHESIS
    // the queue was full of holders that the data side has not reached
    a_evict_holder :
    assert property (@(posedge clk) disable iff (!rst_n) !holder_taken || (queue_full &&
                     (valid_q & ~bank_held) == '0 && (valid_q & data_reached) == '0 &&
                     evict == holder_pick && holder_pick[0]));

    // a bank handed back is not claimed again before its release
    a_ingest_claim_returned :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(chan_take && chan_hit && !chan_take_drop) ||
                     !returned_q[chan_take_bank] || bank_release[chan_take_bank]);
`endif
  end else begin : g_no_holder_evict
    assign holder_pick   = '0;
    assign bank_returned = '0;
  end

  assign evict_target = evict_pick | holder_pick;
  assign evict_want = desc_push && queue_full && !desc_bad && (evict_target != '0);
  assign evict_ok = evict_want && gone_room;
  assign evict = evict_ok ? evict_target : '0;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      leave[s] = (done[s] && (!pending[s] || departs[s])) || evict[s];
    end
  end

  always_comb begin
    int unsigned n;
    gone_next = '0;
    gone_valid_next = '0;
    n = 0;
    for (int g = 0; g < GONE; g++) begin
      if (gone_keep[g]) begin
        gone_next[n] = gone_upd[g];
        gone_valid_next[n] = 1'b1;
        n++;
      end
    end
    for (int s = 0; s < DEPTH; s++) begin
      if (departs[s] || evict[s]) begin
        gone_next[n] = '{
            pkt_id: entry_upd[s].desc.pkt_id,
            skip_chan_pend: entry_upd[s].skip_chan_pend,
            skip_data_pend: entry_upd[s].skip_data_pend,
            skip_evict_pend: evict[s],
            miss_pend: entry_upd[s].miss_pend
        };
        gone_valid_next[n] = 1'b1;
        n++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gone_q       <= '0;
      gone_valid_q <= '0;
    end else begin
      gone_q       <= gone_next;
      gone_valid_q <= gone_valid_next;
    end
  end

  // lowest free tag
  // A tag freed by a leave can go to the next push, while the release of the
  // entry that left is still on its way. The release trails the finish by two
  // cycles and the new entry cannot be finished before it arrives, so the late
  // release matches no entry.
  logic [2*DEPTH-1:0] tag_used;
  logic [TAG_W-1:0] free_tag;

  always_comb begin
    tag_used = '0;
    for (int s = 0; s < DEPTH; s++) begin
      if (valid_q[s]) begin
        tag_used[entry_q[s].tag] = 1'b1;
      end
    end
    free_tag = '0;
    for (int t = 2 * DEPTH - 1; t >= 0; t--) begin
      if (!tag_used[t]) begin
        free_tag = TAG_W'(t);
      end
    end
  end

  // compaction and push
  entry_t pushed;

  always_comb begin
    pushed = '0;
    pushed.desc = desc;
    pushed.tag = free_tag;
  end

  always_comb begin
    entry_next = '0;
    valid_next = '0;
    count_next = '0;
    for (int s = 0; s < DEPTH; s++) begin
      if (valid_q[s] && !leave[s]) begin
        entry_next[count_next[IDX_W-1:0]] = entry_upd[s];
        valid_next[count_next[IDX_W-1:0]] = 1'b1;
        count_next = count_next + 1'b1;
      end
    end
    if (push_ok) begin
      entry_next[count_next[IDX_W-1:0]] = pushed;
      valid_next[count_next[IDX_W-1:0]] = 1'b1;
      count_next = count_next + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      valid_q <= '0;
      count_q <= '0;
    end else begin
      entry_q <= entry_next;
      valid_q <= valid_next;
      count_q <= count_next;
    end
  end

  assign queue_count = count_q;

`ifndef SYNTHESIS
  function automatic logic [DEPTH-1:0] open_flags(input entry_t [DEPTH-1:0] entry);
    for (int s = 0; s < DEPTH; s++) begin
      open_flags[s] = entry[s].data_open;
    end
  endfunction

  function automatic int unsigned open_count(input logic [DEPTH-1:0] valid,
                                             input entry_t [DEPTH-1:0] entry);
    open_count = 0;
    for (int s = 0; s < DEPTH; s++) begin
      if (valid[s] && entry[s].data_open) begin
        open_count++;
      end
    end
  endfunction

  function automatic logic [DEPTH-1:0] settled_flags(input entry_t [DEPTH-1:0] entry);
    for (int s = 0; s < DEPTH; s++) begin
      settled_flags[s] = entry[s].data_done || entry[s].chan_taken;
    end
  endfunction

  function automatic logic [DEPTH-1:0] given_flags(input entry_t [DEPTH-1:0] entry);
    for (int s = 0; s < DEPTH; s++) begin
      given_flags[s] = entry[s].given_up;
    end
  endfunction

  // a given-up entry that still holds a bank whose data done is low
  function automatic logic given_up_holding(
      input logic [DEPTH-1:0] valid, input entry_t [DEPTH-1:0] entry, input logic [1:0] data_done);
    given_up_holding = 1'b0;
    for (int s = 0; s < DEPTH; s++) begin
      if (valid[s] && entry[s].given_up && entry[s].has_bank && !entry[s].chan_done &&
          !data_done[entry[s].bank]) begin
        given_up_holding = 1'b1;
      end
    end
  endfunction

  function automatic logic bank_shared(input logic [DEPTH-1:0] valid,
                                       input entry_t [DEPTH-1:0] entry);
    logic [1:0] held;
    held = '0;
    bank_shared = 1'b0;
    for (int s = 0; s < DEPTH; s++) begin
      if (valid[s] && entry[s].has_bank && !entry[s].chan_done) begin
        bank_shared = bank_shared || held[entry[s].bank];
        held[entry[s].bank] = 1'b1;
      end
    end
  endfunction

  function automatic logic tag_repeated(input logic [DEPTH-1:0] valid,
                                        input entry_t [DEPTH-1:0] entry);
    tag_repeated = 1'b0;
    for (int s = 0; s < DEPTH; s++) begin
      for (int r = s + 1; r < DEPTH; r++) begin
        if (valid[s] && valid[r] && (entry[s].tag == entry[r].tag)) begin
          tag_repeated = 1'b1;
        end
      end
    end
  endfunction

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(DEPTH));

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == COUNT_W'($countones(valid_q)));

  a_valid_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ((valid_q + 1'b1) & valid_q) == '0);

  a_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_count(valid_q, entry_q) <= 1);

  a_bank_single_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_shared(valid_q, entry_q));

  // The checks below are written without implication, so the proof tools
  // read them too.
  a_take_needs_hit :
  assert property (@(posedge clk) disable iff (!rst_n) (!chan_take || chan_hit) &&
      (!data_take || data_hit));

  a_finish_needs_open :
  assert property (@(posedge clk) disable iff (!rst_n) !data_finish || data_take || open_any);

  a_tags_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_repeated(valid_q, entry_q));

  function automatic logic gone_idle(input logic [GONE-1:0] valid, input gone_t [GONE-1:0] gone);
    gone_idle = 1'b0;
    for (int g = 0; g < GONE; g++) begin
      gone_idle = gone_idle ||
          (valid[g] && !(gone[g].skip_chan_pend || gone[g].skip_data_pend ||
          gone[g].skip_evict_pend || gone[g].miss_pend));
    end
  endfunction

  a_gone_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ((gone_valid_q + 1'b1) & gone_valid_q) == '0);

  a_gone_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !gone_idle(gone_valid_q, gone_q));

  // With pushes at least two cycles apart, as APB makes them, the departed
  // list always has room, so no finished entry is held back.
  a_gone_room :
  assert property (@(posedge clk) disable iff (!rst_n) (done & pending & ~departs) == '0);

  // An eviction needs a valid push into a full queue and takes one entry that
  // holds no bank, has no data open and would not leave anyway.
  a_evict_push :
  assert property (@(posedge clk) disable iff (!rst_n)
                   evict == '0 || (desc_push && queue_full && !desc_bad && push_ok));

  a_evict_single :
  assert property (@(posedge clk) disable iff (!rst_n) (evict & (evict - 1'b1)) == '0);

  // Only the eviction of the overdue holder in a queue of two takes a bank.
  a_evict_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (evict & ((bank_held & ~holder_pick) | open_flags(entry_upd) | done)) == '0);

  a_evict_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) (evict & ~(stale | holder_pick)) == '0 &&
                   (evict == '0 || (stale & (evict - 1'b1)) == '0));

  // A waiting opening vector keeps its match, and a waiting start beat keeps
  // its match unless the match's data is finished or the beat takes it now.
  a_evict_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (evict & open_waiting) == '0 &&
                   (evict & start_waiting & ~settled_flags(entry_upd)) == '0);

  // The older of two keepers is given up, once, only while its data is
  // overdue and the data side has reached neither.
  a_give_up_overdue :
  assert property (@(posedge clk) disable iff (!rst_n) (give_up & (give_up - 1'b1)) == '0 &&
                   (give_up & ~keeps) == '0 && (give_up & given_flags(entry_q)) == '0 &&
                   (give_up == '0 || ((keeps & (give_up - 1'b1)) == '0 &&
                   $countones(keeps) == 2 && first_overdue &&
                   (keeps & data_reached) == '0 && chan_bank_wait)));

  // a given-up entry hands its bank back until the release
  a_given_up_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !given_up_holding(valid_q, entry_q, bank_data_done));

  // With an opening vector waiting, only descriptors from its match on are
  // ahead for the a-priori beat.
  a_prior_not_skipped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(prior_ahead_hit && data_probe_open && data_hit) ||
                   (prior_match & ~((DEPTH'(1) << data_idx) - 1'b1)) != '0);

  // With pushes spaced as for a_gone_room, no eviction is refused for room.
  a_evict_room :
  assert property (@(posedge clk) disable iff (!rst_n) !evict_want || gone_room);
`endif

endmodule
