// Descriptor queue under proof, the product's unless QUEUE_REDUCED, with every input free
module bb_queue_formal
  import bb_pkg::*;
#(
`ifdef QUEUE_REDUCED
    localparam bb_cfg_t CFG = BB_CFG_REDUCED,
`else
    localparam bb_cfg_t CFG = BB_CFG_PRODUCT,
`endif
    localparam int unsigned COUNT_W = $clog2(CFG.desc_depth + 1),
    localparam int unsigned TAG_W = $clog2(2 * CFG.desc_depth)
) (
    input logic clk,
    input logic rst_n,

    input logic                 desc_push,
    input bb_desc_t             desc,
    input logic [BB_TIME_W-1:0] time_base,

    input logic [BB_PKT_W-1:0] chan_probe_id,
    input logic                chan_take,
    input logic                chan_take_drop,
    input logic                chan_take_bank,
    input logic                chan_probe_start,
    input logic                chan_bank_wait,

    input logic [BB_PKT_W-1:0] data_probe_id,
    input logic                data_take,
    input logic                data_finish,
    input logic                data_release,
    input logic [   TAG_W-1:0] data_release_tag,
    input logic                data_probe_open,
    input logic                data_head_valid,

    input logic [BB_PKT_W-1:0] prior_probe_id,

    input logic [1:0] bank_ready,
    input logic [1:0] bank_release
);

  // outputs are read only by the checkers
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ COUNT_W-1:0] queue_count;
  logic                chan_ahead;
  logic                chan_hit;
  bb_desc_t            chan_hit_desc;
  logic                chan_hit_data_done;
  logic                data_ahead;
  logic                data_hit;
  bb_desc_t            data_hit_desc;
  logic                data_hit_has_bank;
  logic                data_hit_bank;
  logic [   TAG_W-1:0] data_hit_tag;
  logic                data_open_has_bank;
  logic                data_open_bank;
  logic [   TAG_W-1:0] data_open_tag;
  logic                prior_ahead_hit;
  logic [         1:0] bank_data_done;
  logic                ev_deadline_miss;
  logic [BB_PKT_W-1:0] ev_deadline_pkt;
  logic                ev_packet_skipped;
  logic [BB_PKT_W-1:0] ev_skipped_pkt;
  logic                ev_queue_overflow;
  logic                ev_desc_invalid;
  logic [BB_PKT_W-1:0] ev_push_pkt;
  /* verilator lint_on UNUSEDSIGNAL */

  bb_desc_queue #(
      .CFG(CFG)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .desc_push         (desc_push),
      .desc              (desc),
      .queue_count       (queue_count),
      .time_base         (time_base),
      .chan_probe_id     (chan_probe_id),
      .chan_ahead        (chan_ahead),
      .chan_hit          (chan_hit),
      .chan_hit_desc     (chan_hit_desc),
      .chan_hit_data_done(chan_hit_data_done),
      .chan_take         (chan_take),
      .chan_take_drop    (chan_take_drop),
      .chan_take_bank    (chan_take_bank),
      .chan_probe_start  (chan_probe_start),
      .chan_bank_wait    (chan_bank_wait),
      .data_probe_id     (data_probe_id),
      .data_ahead        (data_ahead),
      .data_hit          (data_hit),
      .data_hit_desc     (data_hit_desc),
      .data_hit_has_bank (data_hit_has_bank),
      .data_hit_bank     (data_hit_bank),
      .data_hit_tag      (data_hit_tag),
      .data_take         (data_take),
      .data_open_has_bank(data_open_has_bank),
      .data_open_bank    (data_open_bank),
      .data_open_tag     (data_open_tag),
      .data_finish       (data_finish),
      .data_release      (data_release),
      .data_release_tag  (data_release_tag),
      .data_probe_open   (data_probe_open),
      .data_head_valid   (data_head_valid),
      .prior_probe_id    (prior_probe_id),
      .prior_ahead_hit   (prior_ahead_hit),
      .bank_ready        (bank_ready),
      .bank_release      (bank_release),
      .bank_data_done    (bank_data_done),
      .ev_deadline_miss  (ev_deadline_miss),
      .ev_deadline_pkt   (ev_deadline_pkt),
      .ev_packet_skipped (ev_packet_skipped),
      .ev_skipped_pkt    (ev_skipped_pkt),
      .ev_queue_overflow (ev_queue_overflow),
      .ev_desc_invalid   (ev_desc_invalid),
      .ev_push_pkt       (ev_push_pkt)
  );

  // Reset is held in the first cycle. Later resets are free, so every
  // property must also hold from a reset in mid-run.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

`ifdef QUEUE_PUSH_SPACED
  // an APB write takes a setup and an access cycle
  logic push_1q;

  always_ff @(posedge clk) begin
    push_1q <= desc_push;
  end

  always_comb begin
    assume (!(push_1q && desc_push));
  end
`endif

`ifdef QUEUE_BANK_MODEL
  // Channel memory as bb_chan_mem answers the queue. A claimed bank fills
  // until the prover ends the fill, and stays READY until its release. The
  // release is registered and follows bank_data_done while the bank is READY
  // or ends its fill. The ingest claims only a FREE bank.
  typedef enum logic [1:0] {
    BANK_FREE,
    BANK_FILL,
    BANK_READY
  } bank_state_t;

  // The prover drives this undriven choice freely. It is a net, because
  // the frontend gives an undriven variable the value x, which the
  // optimizer then folds to a constant, and no bank would ever be READY.
  (* anyseq *) wire [1:0] fill_done;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    bank_state_t state_q;
    logic        release_q;
    logic        claim;

    assign claim = chan_take && chan_hit && !chan_take_drop && (chan_take_bank == 1'(b));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q   <= BANK_FREE;
        release_q <= 1'b0;
      end else begin
        unique case (state_q)
          BANK_FREE:  if (claim) state_q <= BANK_FILL;
          BANK_FILL:  if (fill_done[b]) state_q <= BANK_READY;
          BANK_READY: if (release_q) state_q <= BANK_FREE;
          default:    state_q <= BANK_FREE;
        endcase
        release_q <= bank_data_done[b] && !release_q &&
            ((state_q == BANK_READY) || ((state_q == BANK_FILL) && fill_done[b]));
      end
    end

    always_comb begin
      assume (bank_release[b] == release_q);
      assume (bank_ready[b] == (state_q == BANK_READY));
      assume (!claim || state_q == BANK_FREE);
    end
  end
`endif

endmodule

bind bb_desc_queue bb_queue_props #(
    .CFG    (CFG),
    .ENTRY_W($bits(entry_t)),
    .GONE_W ($bits(gone_t))
) u_queue_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .desc_push         (desc_push),
    .desc              (desc),
    .valid_q           (valid_q),
    .entry_q           (entry_q),
    .entry_upd         (entry_upd),
    .count_q           (count_q),
    .chan_probe_id     (chan_probe_id),
    .chan_probe_start  (chan_probe_start),
    .chan_bank_wait    (chan_bank_wait),
    .chan_take         (chan_take),
    .chan_hit          (chan_hit),
    .chan_idx          (chan_idx),
    .chan_skip         (chan_skip),
    .chan_take_drop    (chan_take_drop),
    .chan_take_bank    (chan_take_bank),
    .data_probe_id     (data_probe_id),
    .data_probe_open   (data_probe_open),
    .data_head_valid   (data_head_valid),
    .data_take         (data_take),
    .data_hit          (data_hit),
    .data_idx          (data_idx),
    .data_skip         (data_skip),
    .data_hit_has_bank (data_hit_has_bank),
    .data_hit_tag      (data_hit_tag),
    .open_any          (open_any),
    .data_open_has_bank(data_open_has_bank),
    .data_open_tag     (data_open_tag),
    .data_finish       (data_finish),
    .data_release      (data_release),
    .data_release_tag  (data_release_tag),
    .prior_probe_id    (prior_probe_id),
    .prior_ahead_hit   (prior_ahead_hit),
    .bank_ready        (bank_ready),
    .bank_release      (bank_release),
    .bank_data_done    (bank_data_done),
    .overdue_q         (overdue_q),
    .age_q             (age_q),
    .ev_packet_skipped (ev_packet_skipped),
    .ev_skipped_pkt    (ev_skipped_pkt),
    .leave             (leave),
    .evict             (evict),
    .gone_valid_q      (gone_valid_q),
    .gone_q            (gone_q)
);
