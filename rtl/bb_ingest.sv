// Ingest: channel input, data input and descriptor queue
//
// Each stream input passes a two-entry register slice, so every TREADY at the
// ports is a flop. The channel side and the data side take beats from the
// slice heads and share the descriptor queue, and their events are merged
// into one event word for the register block.
module bb_ingest #(
    parameter bb_pkg::bb_cfg_t CFG = bb_pkg::BB_CFG_PRODUCT,
    parameter type req_t = bb_pkg::bb_qr_req_t,
    parameter type vec_t = bb_pkg::bb_vec_t,
    parameter type desc_t = bb_pkg::bb_desc_t,
    localparam int unsigned NSC_W = bb_pkg::BB_NSC_W,
    localparam int unsigned PKT_W = bb_pkg::BB_PKT_W,
    localparam int unsigned COUNT_W = $clog2(CFG.desc_depth + 1),
    localparam int unsigned BEAT_W = bb_pkg::BB_BEAT_ENTRIES * 2 * bb_pkg::BB_SAMPLE_W,
    localparam int unsigned Y_W = CFG.antennas * 2 * bb_pkg::BB_SAMPLE_W
) (
    input logic clk,
    input logic rst_n,

    // register block and time base
    input  logic                                                          enable,
    input  bb_pkg::bb_settings_t                                          settings,
    input  logic                                                          desc_push,
    input  desc_t                                                         desc,
    output logic                 [                COUNT_W-1:0]            queue_count,
    input  logic                 [      bb_pkg::BB_TIME_W-1:0]            time_base,
    input  logic                                                          cycle_parity,
    input  logic                 [bb_pkg::BB_PRIOR_WAIT_W-1:0]            prior_wait,
    output bb_pkg::bb_events_t                                            events,
    output logic                 [      bb_pkg::BB_EVENTS-1:0][PKT_W-1:0] event_pkt,

    // channel stream
    input  logic                               s_axis_chan_tvalid,
    output logic                               s_axis_chan_tready,
    input  logic                  [BEAT_W-1:0] s_axis_chan_tdata,
    input  bb_pkg::bb_chan_user_t              s_axis_chan_tuser,
    input  logic                               s_axis_chan_tlast,

    // received vectors
    input  logic                          s_axis_rx_tvalid,
    output logic                          s_axis_rx_tready,
    input  logic                [Y_W-1:0] s_axis_rx_tdata,
    input  bb_pkg::bb_rx_user_t           s_axis_rx_tuser,
    input  logic                          s_axis_rx_tlast,

    // a-priori LLRs, TLAST is not used
    input  logic                                             s_axis_prior_tvalid,
    output logic                                             s_axis_prior_tready,
    input  logic                   [bb_pkg::BB_LLR_BITS-1:0] s_axis_prior_tdata,
    input  bb_pkg::bb_prior_user_t                           s_axis_prior_tuser,

    // sorted QR
    output logic qr_in_valid,
    input  logic qr_in_ready,
    output req_t qr_in_req,

    // channel memory
    output logic                                        claim,
    output logic                                        claim_bank,
    output bb_pkg::bb_settings_t                        claim_settings,
    output logic                                        chan_end,
    output logic                                        chan_end_bank,
    output logic                 [NSC_W-1:0]            chan_end_rows,
    input  logic                 [      1:0]            bank_free,
    input  logic                 [      1:0]            bank_ready,
    input  logic                 [      1:0][NSC_W-1:0] bank_rows,
    input  bb_pkg::bb_settings_t [      1:0]            bank_settings,
    input  logic                 [      1:0]            bank_release,
    output logic                 [      1:0]            bank_data_done,

    // vector pipeline, the read one cycle ahead of its vector
    output logic                       read_valid,
    output logic                       read_bank,
    output logic [bb_pkg::BB_SC_W-1:0] read_addr,
    output logic                       vec_valid,
    output vec_t                       vec
);

  import bb_pkg::*;

  localparam int unsigned TAG_W = $clog2(2 * CFG.desc_depth);

  // input slices
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    bb_chan_user_t     user;
    logic              last;
  } chan_beat_t;

  typedef struct packed {
    logic [Y_W-1:0] data;
    bb_rx_user_t    user;
    logic           last;
  } rx_beat_t;

  typedef struct packed {
    logic [BB_LLR_BITS-1:0] data;
    bb_prior_user_t         user;
  } prior_beat_t;

  chan_beat_t  chan_in;
  chan_beat_t  chan_head;
  logic        chan_valid;
  logic        chan_ready;
  rx_beat_t    rx_in;
  rx_beat_t    rx_head;
  logic        rx_valid;
  logic        rx_ready;
  prior_beat_t prior_in;
  prior_beat_t prior_head;
  logic        prior_valid;
  logic        prior_ready;

  assign chan_in  = '{data: s_axis_chan_tdata, user: s_axis_chan_tuser, last: s_axis_chan_tlast};
  assign rx_in    = '{data: s_axis_rx_tdata, user: s_axis_rx_tuser, last: s_axis_rx_tlast};
  assign prior_in = '{data: s_axis_prior_tdata, user: s_axis_prior_tuser};

  bb_axis_slice #(
      .payload_t(chan_beat_t)
  ) u_chan_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (s_axis_chan_tvalid),
      .in_ready   (s_axis_chan_tready),
      .in_payload (chan_in),
      .out_valid  (chan_valid),
      .out_ready  (chan_ready),
      .out_payload(chan_head)
  );

  bb_axis_slice #(
      .payload_t(rx_beat_t)
  ) u_rx_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (s_axis_rx_tvalid),
      .in_ready   (s_axis_rx_tready),
      .in_payload (rx_in),
      .out_valid  (rx_valid),
      .out_ready  (rx_ready),
      .out_payload(rx_head)
  );

  bb_axis_slice #(
      .payload_t(prior_beat_t)
  ) u_prior_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (s_axis_prior_tvalid),
      .in_ready   (s_axis_prior_tready),
      .in_payload (prior_in),
      .out_valid  (prior_valid),
      .out_ready  (prior_ready),
      .out_payload(prior_head)
  );

  // queue links
  logic  [PKT_W-1:0] chan_probe_id;
  logic              chan_ahead;
  logic              chan_hit;
  desc_t             chan_hit_desc;
  logic              chan_hit_data_done;
  logic              chan_take;
  logic              chan_take_drop;
  logic              chan_take_bank;
  logic              chan_probe_start;
  logic              chan_bank_wait;

  logic  [PKT_W-1:0] data_probe_id;
  logic              data_ahead;
  logic              data_hit;
  desc_t             data_hit_desc;
  logic              data_hit_has_bank;
  logic              data_hit_bank;
  logic  [TAG_W-1:0] data_hit_tag;
  logic              data_take;
  logic              data_open_has_bank;
  logic              data_open_bank;
  logic  [TAG_W-1:0] data_open_tag;
  logic              data_finish;
  logic              data_release;
  logic  [TAG_W-1:0] data_release_tag;
  logic              data_probe_open;

  // events by source
  logic              chan_framing_drop;
  logic  [PKT_W-1:0] chan_framing_pkt;
  logic              chan_channel_drop;
  logic              chan_channel_length;
  logic  [PKT_W-1:0] chan_channel_pkt;
  logic              data_framing_drop;
  logic  [PKT_W-1:0] data_framing_pkt;
  logic              data_apriori_error;
  logic  [PKT_W-1:0] data_apriori_pkt;
  logic              data_not_ready;
  logic              data_index_error;
  logic  [PKT_W-1:0] data_vector_pkt;
  logic              prior_ahead_hit;
  logic              queue_deadline_miss;
  logic  [PKT_W-1:0] queue_deadline_pkt;
  logic              queue_packet_skipped;
  logic  [PKT_W-1:0] queue_skipped_pkt;
  logic              queue_overflow;
  logic              queue_desc_invalid;
  logic  [PKT_W-1:0] queue_push_pkt;

  bb_desc_queue #(
      .CFG   (CFG),
      .desc_t(desc_t)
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
      .data_head_valid   (rx_valid),
      .prior_probe_id    (prior_head.user.pkt_id),
      .prior_ahead_hit   (prior_ahead_hit),
      .bank_ready        (bank_ready),
      .bank_release      (bank_release),
      .bank_data_done    (bank_data_done),
      .ev_deadline_miss  (queue_deadline_miss),
      .ev_deadline_pkt   (queue_deadline_pkt),
      .ev_packet_skipped (queue_packet_skipped),
      .ev_skipped_pkt    (queue_skipped_pkt),
      .ev_queue_overflow (queue_overflow),
      .ev_desc_invalid   (queue_desc_invalid),
      .ev_push_pkt       (queue_push_pkt)
  );

  bb_ingest_chan #(
      .req_t (req_t),
      .desc_t(desc_t)
  ) u_chan (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable             (enable),
      .settings           (settings),
      .chan_valid         (chan_valid),
      .chan_ready         (chan_ready),
      .chan_data          (chan_head.data),
      .chan_user          (chan_head.user),
      .chan_last          (chan_head.last),
      .probe_id           (chan_probe_id),
      .queue_ahead        (chan_ahead),
      .queue_hit          (chan_hit),
      .queue_hit_desc     (chan_hit_desc),
      .queue_hit_data_done(chan_hit_data_done),
      .take               (chan_take),
      .take_drop          (chan_take_drop),
      .take_bank          (chan_take_bank),
      .probe_start        (chan_probe_start),
      .bank_wait          (chan_bank_wait),
      .bank_free          (bank_free),
      .claim              (claim),
      .claim_bank         (claim_bank),
      .claim_settings     (claim_settings),
      .chan_end           (chan_end),
      .chan_end_bank      (chan_end_bank),
      .chan_end_rows      (chan_end_rows),
      .qr_in_valid        (qr_in_valid),
      .qr_in_ready        (qr_in_ready),
      .qr_in_req          (qr_in_req),
      .ev_framing_drop    (chan_framing_drop),
      .ev_framing_pkt     (chan_framing_pkt),
      .ev_channel_drop    (chan_channel_drop),
      .ev_channel_length  (chan_channel_length),
      .ev_channel_pkt     (chan_channel_pkt)
  );

  bb_ingest_data #(
      .CFG   (CFG),
      .vec_t (vec_t),
      .desc_t(desc_t)
  ) u_data (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable             (enable),
      .cycle_parity       (cycle_parity),
      .prior_wait         (prior_wait),
      .rx_valid           (rx_valid),
      .rx_ready           (rx_ready),
      .rx_data            (rx_head.data),
      .rx_user            (rx_head.user),
      .rx_last            (rx_head.last),
      .prior_valid        (prior_valid),
      .prior_ready        (prior_ready),
      .prior_data         (prior_head.data),
      .prior_user         (prior_head.user),
      .probe_id           (data_probe_id),
      .queue_ahead        (data_ahead),
      .queue_hit          (data_hit),
      .queue_hit_desc     (data_hit_desc),
      .queue_hit_has_bank (data_hit_has_bank),
      .queue_hit_bank     (data_hit_bank),
      .queue_hit_tag      (data_hit_tag),
      .take               (data_take),
      .queue_open_has_bank(data_open_has_bank),
      .queue_open_bank    (data_open_bank),
      .queue_open_tag     (data_open_tag),
      .finish             (data_finish),
      .release_valid      (data_release),
      .release_tag        (data_release_tag),
      .probe_open         (data_probe_open),
      .prior_ahead_hit    (prior_ahead_hit),
      .bank_ready         (bank_ready),
      .bank_rows          (bank_rows),
      .bank_settings      (bank_settings),
      .read_valid         (read_valid),
      .read_bank          (read_bank),
      .read_addr          (read_addr),
      .vec_valid          (vec_valid),
      .vec                (vec),
      .ev_framing_drop    (data_framing_drop),
      .ev_framing_pkt     (data_framing_pkt),
      .ev_apriori_error   (data_apriori_error),
      .ev_apriori_pkt     (data_apriori_pkt),
      .ev_not_ready       (data_not_ready),
      .ev_index_error     (data_index_error),
      .ev_vector_pkt      (data_vector_pkt)
  );

  // event merge, the output unit owns OVERRUN
  always_comb begin
    events = '0;
    events.not_ready = data_not_ready;
    events.framing_drop_vec = data_framing_drop;
    events.framing_drop_chan = chan_framing_drop;
    events.channel_drop = chan_channel_drop;
    events.deadline_miss = queue_deadline_miss;
    events.index_error = data_index_error;
    events.channel_length = chan_channel_length;
    events.apriori_error = data_apriori_error;
    events.queue_overflow = queue_overflow;
    events.desc_invalid = queue_desc_invalid;
    events.packet_skipped = queue_packet_skipped;

    event_pkt = '0;
    event_pkt[BB_EV_NOT_READY] = data_vector_pkt;
    // a vector drop and a channel drop in one cycle share code 1
    event_pkt[BB_EV_FRAMING_DROP] = data_framing_drop ? data_framing_pkt : chan_framing_pkt;
    event_pkt[BB_EV_CHANNEL_DROP] = chan_channel_pkt;
    event_pkt[BB_EV_DEADLINE_MISS] = queue_deadline_pkt;
    event_pkt[BB_EV_INDEX_ERROR] = data_vector_pkt;
    event_pkt[BB_EV_CHANNEL_LENGTH] = chan_channel_pkt;
    event_pkt[BB_EV_APRIORI_ERROR] = data_apriori_pkt;
    event_pkt[BB_EV_QUEUE_OVERFLOW] = queue_push_pkt;
    event_pkt[BB_EV_DESC_INVALID] = queue_push_pkt;
    event_pkt[BB_EV_PACKET_SKIPPED] = queue_skipped_pkt;
  end

endmodule
