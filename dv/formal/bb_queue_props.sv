// Descriptor ownership by the two sides, bound into bb_desc_queue
module bb_queue_props #(
    parameter bb_pkg::bb_cfg_t CFG = bb_pkg::BB_CFG_PRODUCT,
    // width of one queue entry: the descriptor, the tag, then FLAG_W flags
    parameter int unsigned ENTRY_W = 1,
    localparam int unsigned DEPTH = CFG.desc_depth,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned TAG_W = $clog2(2 * DEPTH),
    localparam int unsigned IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              desc_push,
    input bb_pkg::bb_desc_t                  desc,
    input logic   [  DEPTH-1:0]              valid_q,
    input logic   [  DEPTH-1:0][ENTRY_W-1:0] entry_q,
    input logic   [  DEPTH-1:0][ENTRY_W-1:0] entry_upd,
    input logic   [COUNT_W-1:0]              count_q,
    input logic                              chan_take,
    input logic                              chan_hit,
    input logic   [  IDX_W-1:0]              chan_idx,
    input logic   [  DEPTH-1:0]              chan_skip,
    input logic                              chan_take_drop,
    input logic                              chan_take_bank,
    input logic                              chan_probe_start,
    input logic                              data_take,
    input logic                              data_hit,
    input logic   [  IDX_W-1:0]              data_idx,
    input logic   [  DEPTH-1:0]              data_skip,
    input logic   [  TAG_W-1:0]              data_hit_tag,
    input logic                              open_any,
    input logic   [  TAG_W-1:0]              data_open_tag,
    input logic                              data_finish,
    input logic                              data_release,
    input logic   [  TAG_W-1:0]              data_release_tag,
    input logic                              data_probe_open,
    input logic   [        1:0]              bank_release,
    input logic   [        1:0]              bank_ready,
    input logic   [        1:0]              overdue,
    input logic   [  DEPTH-1:0]              leave,
    input logic   [  DEPTH-1:0]              evict
);

  import bb_pkg::*;

  localparam int unsigned FLAG_W = 18;
  localparam int unsigned DESC_W = $bits(bb_desc_t);
  // flag positions from the low end of an entry
  localparam int unsigned GIVEN_UP_BIT = 17;
  localparam int unsigned CHAN_DONE_BIT = 15;
  localparam int unsigned DATA_DONE_BIT = 12;
  localparam int unsigned DATA_RELEASED_BIT = 11;
  localparam int unsigned HAS_BANK_BIT = 10;
  localparam int unsigned BANK_BIT = 9;
  localparam int unsigned MISSED_BIT = 5;

  // The entry is passed as bits, because a bind cannot name the queue's own
  // entry type. A changed entry layout stops the elaboration here.
  if (ENTRY_W != DESC_W + TAG_W + FLAG_W) begin : g_bad_entry
    $error("bb_queue_props: entry of %0d bits does not match its layout", ENTRY_W);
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
    logic       data_seen;
    logic       data_open;
    logic       data_done;
    logic [1:0] finish_age;
  } record_t;

  logic    [DEPTH-1:0] shadow_valid_q;
  record_t [DEPTH-1:0] shadow_q;
  record_t [DEPTH-1:0] shadow_upd;
  logic    [DEPTH-1:0] shadow_valid_next;
  record_t [DEPTH-1:0] shadow_next;

  // what each side does to each entry in this cycle
  logic [DEPTH-1:0] reached_twice;
  logic [DEPTH-1:0] left_early;
  logic [DEPTH-1:0] release_match;
  logic [DEPTH-1:0] release_due;
  logic [DEPTH-1:0] stale;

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
      if (shadow_q[s].bank_held && bank_release[shadow_q[s].bank]) begin
        shadow_upd[s].bank_held = 1'b0;
        shadow_upd[s].chan_done = 1'b1;
      end
      if (data_reach) begin
        shadow_upd[s].data_seen = 1'b1;
      end
      if (data_take && (data_skip[s] || (data_hit_here && data_finish))) begin
        shadow_upd[s].data_done = 1'b1;
      end
      if (data_take && data_hit_here && !data_finish) begin
        shadow_upd[s].data_open = 1'b1;
      end
      if (!data_take && data_finish && shadow_q[s].data_open) begin
        shadow_upd[s].data_open = 1'b0;
        shadow_upd[s].data_done = 1'b1;
      end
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
          && !shadow_upd[s].bank_held && !shadow_upd[s].data_open
          && !(data_probe_open && data_hit_here)
          && (shadow_upd[s].data_done || shadow_upd[s].chan_lost || entry_upd[s][GIVEN_UP_BIT]
          || (entry_upd[s][MISSED_BIT] && !shadow_upd[s].chan_seen
          && !(chan_probe_start && chan_hit_here)));
      release_match[s] = valid_q[s] && (entry_q[s][FLAG_W+:TAG_W] == data_release_tag)
          && entry_q[s][DATA_DONE_BIT] && !entry_q[s][DATA_RELEASED_BIT];
      release_due[s] = data_release && shadow_valid_q[s] && (shadow_q[s].finish_age == 2'd2);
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
      shadow_q       <= '0;
    end else begin
      shadow_valid_q <= shadow_valid_next;
      shadow_q       <= shadow_next;
    end
  end

  logic [DEPTH-1:0] desc_differs;

  always_comb begin
    for (int s = 0; s < DEPTH; s++) begin
      desc_differs[s] = shadow_valid_q[s] && (entry_q[s][FLAG_W+TAG_W+:DESC_W] != shadow_q[s].desc);
    end
  end

  // A push that is taken goes behind the older entries, and every entry keeps
  // its descriptor.
  a_entries_follow :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q == shadow_valid_q
                   && desc_differs == '0);

  // each side reaches a descriptor once, by a take or a skip
  a_reach_once :
  assert property (@(posedge clk) disable iff (!rst_n) reached_twice == '0);

  // an entry leaves only once both sides are done with it, or by eviction
  a_leave_when_done :
  assert property (@(posedge clk) disable iff (!rst_n) left_early == '0);

  // A valid push into a full queue evicts the oldest stale entry or none, and
  // nothing else evicts. A queue of two that holds two READY bank holders,
  // neither reached by the data side and the older one overdue, evicts the
  // later one when none is stale.
  logic [DEPTH-1:0] stale_oldest;
  logic             holders_unreached;
  logic [DEPTH-1:0] evict_due;

  always_comb begin
    holders_unreached = (DEPTH == 2) && !shadow_q[0].data_seen && !(data_probe_open && data_hit) &&
        (&bank_ready) && overdue[entry_q[0][BANK_BIT]];
    for (int s = 0; s < DEPTH; s++) begin
      holders_unreached = holders_unreached && shadow_upd[s].bank_held;
    end
  end

  assign stale_oldest = stale & ~(stale - 1'b1);
  assign evict_due = (stale != '0) ? stale_oldest :
      (holders_unreached ? DEPTH'(1) << (DEPTH - 1) : '0);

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

  // a data release names at most one entry
  a_release_single :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !data_release || (release_match & (release_match - 1'b1)) == '0);

  // A release lands on the entry finished two cycles before, if it is still
  // queued, and on no other, even when a later push took a freed tag.
  a_release_own :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (data_release ? release_match : '0) == release_due);

  // What the ingest guarantees. The proof of the queue alone assumes these,
  // and every top-level simulation and the proof of the reduced top check them.
  logic             finish_1q;
  logic             finish_2q;
  logic [TAG_W-1:0] finish_tag_1q;
  logic [TAG_W-1:0] finish_tag_2q;
  logic [      1:0] bank_held;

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
    end
  end

  // the data side opens a packet only while none is open
  a_ingest_take_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !data_take || !open_any);

  // the release of a finished packet follows two cycles later with its tag
  a_ingest_release :
  assert property (@(posedge clk) disable iff (!rst_n) data_release == finish_2q
                   && (!data_release || data_release_tag == finish_tag_2q));

  // a bank is claimed only once its holder releases it
  a_ingest_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(chan_take && chan_hit && !chan_take_drop)
                   || !bank_held[chan_take_bank] || bank_release[chan_take_bank]);

endmodule
