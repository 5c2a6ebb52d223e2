// Channel input
//
// Takes channel beats from the head of the input slice, frames them by packet
// id against the descriptor queue, claims a free bank at the start beat and
// gathers the beats of each subcarrier (N_s columns of N_rx / 4 antenna
// groups) into one request for the sorted QR. The QR request is a single
// register, and the beat that completes a subcarrier waits until it is empty,
// which paces the input to the QR rate. Length errors and a beat of the wrong
// antenna group end the packet early or discard the beats past its end.
// A start beat that waits at the head tells the queue so, and one that waits
// for a bank lets the queue give up the channel of a bank holder whose data
// is overdue.
module bb_ingest_chan #(
    parameter type req_t = bb_pkg::bb_qr_req_t,
    parameter type desc_t = bb_pkg::bb_desc_t,
    localparam int unsigned NSC_W = bb_pkg::BB_NSC_W,
    localparam int unsigned PKT_W = bb_pkg::BB_PKT_W,
    localparam int unsigned BEAT_W = bb_pkg::BB_BEAT_ENTRIES * 2 * bb_pkg::BB_SAMPLE_W
) (
    input logic clk,
    // the assertions use rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                 enable,
    input bb_pkg::bb_settings_t settings,

    // channel stream, head of the input slice
    input  logic                               chan_valid,
    output logic                               chan_ready,
    input  logic                  [BEAT_W-1:0] chan_data,
    input  bb_pkg::bb_chan_user_t              chan_user,
    input  logic                               chan_last,

    // descriptor queue
    output logic  [PKT_W-1:0] probe_id,
    input  logic              queue_ahead,
    input  logic              queue_hit,
    // the deadline and N_sym are not used by the channel side
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t             queue_hit_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              queue_hit_data_done,
    output logic              take,
    output logic              take_drop,
    output logic              take_bank,
    output logic              probe_start,
    output logic              bank_wait,

    // channel memory
    input  logic                 [      1:0] bank_free,
    output logic                             claim,
    output logic                             claim_bank,
    output bb_pkg::bb_settings_t             claim_settings,
    output logic                             chan_end,
    output logic                             chan_end_bank,
    output logic                 [NSC_W-1:0] chan_end_rows,

    // sorted QR
    output logic qr_in_valid,
    input  logic qr_in_ready,
    output req_t qr_in_req,

    // events
    output logic             ev_framing_drop,
    output logic [PKT_W-1:0] ev_framing_pkt,
    output logic             ev_channel_drop,
    output logic             ev_channel_length,
    output logic [PKT_W-1:0] ev_channel_pkt
);

  import bb_pkg::*;

  // beats of a subcarrier held until the one that completes it
  localparam int unsigned HELD = BB_STREAMS * BB_CHAN_GROUPS - 1;

  typedef enum logic [1:0] {
    CHAN_IDLE    = 2'd0,
    CHAN_OPEN    = 2'd1,
    CHAN_DISCARD = 2'd2,
    CHAN_REJECT  = 2'd3
  } chan_state_e;

  chan_state_e                                state_q;
  chan_state_e                                state_next;

  // packet context
  logic        [           2:0]               streams_q;
  logic        [     NSC_W-1:0]               subcarriers_q;
  logic        [BB_STREAMS-1:0][BB_MOD_W-1:0] mods_q;
  logic        [    BB_G_W-1:0]               g_q;
  logic        [BB_G_EXP_W-1:0]               g_exp_q;
  logic                                       mmse_q;
  logic                                       bank_q;
  logic        [     PKT_W-1:0]               pkt_q;
  logic        [           1:0]               column_q;
  logic        [     NSC_W-1:0]               index_q;
  logic                                       eight_q;
  logic                                       group_q;
  logic        [      HELD-1:0][  BEAT_W-1:0] held_q;

  // current beat in packet terms
  logic                                       beat;
  logic                                       start_beat;
  logic                                       first_free;
  logic                                       open_now;
  logic                                       in_packet;
  logic        [           2:0]               cur_streams;
  logic        [     NSC_W-1:0]               cur_subcarriers;
  logic        [BB_STREAMS-1:0][BB_MOD_W-1:0] cur_mods;
  logic        [    BB_G_W-1:0]               cur_g;
  logic        [BB_G_EXP_W-1:0]               cur_g_exp;
  logic                                       cur_mmse;
  logic                                       cur_bank;
  logic        [     PKT_W-1:0]               cur_pkt;
  logic        [           1:0]               cur_column;
  logic        [     NSC_W-1:0]               cur_index;
  logic                                       cur_eight;
  logic                                       cur_group;
  logic                                       group_ok;
  logic                                       last_column;
  logic                                       completes;
  logic                                       last_beat;

  logic                                       req_valid_q;
  req_t                                       req_q;
  logic                                       issue;

  assign beat = chan_valid && chan_ready;
  // A beat of group 1 never starts a packet, so the second half of a column
  // that runs on across a reset is not taken for a start.
  assign start_beat = (chan_user.subcarrier == '0) && (chan_user.column == '0) &&
      (chan_user.group == 1'b0);
  assign first_free = !bank_free[0];
  assign probe_id = chan_user.pkt_id;

  // a start beat takes the packet context from the queue
  always_comb begin
    if (state_q == CHAN_IDLE) begin
      cur_streams     = queue_hit_desc.n_streams;
      cur_subcarriers = queue_hit_desc.n_sc;
      cur_mods        = queue_hit_desc.mods;
      cur_g           = queue_hit_desc.g;
      cur_g_exp       = queue_hit_desc.g_exp;
      cur_mmse        = queue_hit_desc.qr_mmse;
      cur_bank        = first_free;
      cur_pkt         = queue_hit_desc.pkt_id;
      cur_column      = '0;
      cur_index       = '0;
      cur_eight       = (queue_hit_desc.n_rx == BB_NRX_8);
      cur_group       = 1'b0;
    end else begin
      cur_streams     = streams_q;
      cur_subcarriers = subcarriers_q;
      cur_mods        = mods_q;
      cur_g           = g_q;
      cur_g_exp       = g_exp_q;
      cur_mmse        = mmse_q;
      cur_bank        = bank_q;
      cur_pkt         = pkt_q;
      cur_column      = column_q;
      cur_index       = index_q;
      cur_eight       = eight_q;
      cur_group       = group_q;
    end
  end

  // beat n of a packet carries group n mod 2 with eight antennas, else 0
  assign group_ok    = (chan_user.group == cur_group);
  assign last_column = ({1'b0, cur_column} == cur_streams - 3'd1);
  assign completes   = last_column && (cur_group || !cur_eight);
  assign last_beat   = completes && (cur_index == cur_subcarriers - 1'b1);

  // ready and framing
  logic can_open;

  assign can_open = enable && queue_ahead;

  always_comb begin
    chan_ready = 1'b1;
    open_now = 1'b0;
    take = 1'b0;
    take_drop = 1'b0;
    ev_framing_drop = 1'b0;
    ev_channel_drop = 1'b0;
    unique case (state_q)
      CHAN_IDLE: begin
        if (start_beat && !can_open) begin
          chan_ready = 1'b0;
        end else if (start_beat && queue_hit && queue_hit_data_done) begin
          take = beat;
          take_drop = 1'b1;
          ev_channel_drop = beat;
        end else if (start_beat && queue_hit) begin
          chan_ready = (|bank_free) && !(completes && req_valid_q);
          open_now = beat;
          take = beat;
        end else begin
          ev_framing_drop = beat;
        end
      end
      CHAN_OPEN: chan_ready = !(completes && group_ok && req_valid_q);
      CHAN_REJECT: ev_framing_drop = beat;
      default: ;
    endcase
  end

  // start beat at the head, and one that waits for a bank
  assign probe_start = (state_q == CHAN_IDLE) && chan_valid && start_beat;
  assign bank_wait = probe_start && can_open && queue_hit && !queue_hit_data_done && !(|bank_free);

  assign in_packet = open_now || ((state_q == CHAN_OPEN) && beat);
  assign take_bank = first_free;
  assign claim = open_now;
  assign claim_bank = first_free;
  assign claim_settings = settings;

  // packet progress
  always_comb begin
    state_next = state_q;
    issue = 1'b0;
    chan_end = 1'b0;
    chan_end_rows = '0;
    ev_channel_length = 1'b0;
    if (in_packet && !group_ok) begin
      chan_end = 1'b1;
      chan_end_rows = cur_index;
      ev_channel_length = 1'b1;
      state_next = chan_last ? CHAN_IDLE : CHAN_DISCARD;
    end else if (in_packet) begin
      issue = completes;
      state_next = CHAN_OPEN;
      if (chan_last) begin
        chan_end = 1'b1;
        chan_end_rows = completes ? cur_index + 1'b1 : cur_index;
        ev_channel_length = !last_beat;
        state_next = CHAN_IDLE;
      end else if (last_beat) begin
        chan_end = 1'b1;
        chan_end_rows = cur_subcarriers;
        ev_channel_length = 1'b1;
        state_next = CHAN_DISCARD;
      end
    end else if (beat) begin
      unique case (state_q)
        CHAN_IDLE: begin
          if (start_beat && queue_hit && !chan_last) begin
            state_next = CHAN_DISCARD;
          end else if (start_beat && !chan_last) begin
            state_next = CHAN_REJECT;
          end
        end
        CHAN_DISCARD, CHAN_REJECT: begin
          if (chan_last) begin
            state_next = CHAN_IDLE;
          end
        end
        default: ;
      endcase
    end
  end

  assign chan_end_bank  = cur_bank;
  assign ev_framing_pkt = chan_user.pkt_id;
  assign ev_channel_pkt = ev_channel_drop ? chan_user.pkt_id : cur_pkt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= CHAN_IDLE;
      streams_q     <= '0;
      subcarriers_q <= '0;
      mods_q        <= '0;
      g_q           <= '0;
      g_exp_q       <= '0;
      mmse_q        <= 1'b0;
      bank_q        <= 1'b0;
      pkt_q         <= '0;
      column_q      <= '0;
      index_q       <= '0;
      eight_q       <= 1'b0;
      group_q       <= 1'b0;
    end else begin
      state_q <= state_next;
      if (open_now) begin
        streams_q     <= cur_streams;
        subcarriers_q <= cur_subcarriers;
        mods_q        <= cur_mods;
        g_q           <= cur_g;
        g_exp_q       <= cur_g_exp;
        mmse_q        <= cur_mmse;
        bank_q        <= cur_bank;
        pkt_q         <= cur_pkt;
        eight_q       <= cur_eight;
      end
      if (in_packet) begin
        group_q <= cur_eight && !cur_group;
        if (completes) begin
          column_q <= '0;
        end else if (cur_group || !cur_eight) begin
          column_q <= cur_column + 1'b1;
        end else begin
          column_q <= cur_column;
        end
        index_q <= completes ? cur_index + 1'b1 : cur_index;
      end
    end
  end

  // held beats by column and group, data only
  // The beat of column 3 and group 1 always completes its subcarrier, so it
  // has no place.
  logic [2:0] cur_place;

  assign cur_place = {cur_column, cur_group};

  always_ff @(posedge clk) begin
    if (in_packet && !completes) begin
      held_q[cur_place] <= chan_data;
    end
  end

  // QR request, absent antennas zero
  req_t req_next;

  always_comb begin
    req_next = '0;
    for (int j = 0; j < BB_STREAMS; j++) begin
      for (int g = 0; g < BB_CHAN_GROUPS; g++) begin
        logic [2:0] place;
        place = 3'(j * BB_CHAN_GROUPS + g);
        if ((g == 0) || cur_eight) begin
          if (place == cur_place) begin
            req_next.h[j][BB_BEAT_ENTRIES*g+:BB_BEAT_ENTRIES] = chan_data;
          end else if ((place < cur_place) && (place < 3'(HELD))) begin
            req_next.h[j][BB_BEAT_ENTRIES*g+:BB_BEAT_ENTRIES] = held_q[place];
          end
        end
      end
    end
    req_next.n_rx = cur_eight ? BB_NRX_8 : BB_NRX_4;
    req_next.n_streams = cur_streams;
    req_next.mods = cur_mods;
    req_next.g = cur_g;
    req_next.g_exp = cur_g_exp;
    req_next.qr_mmse = cur_mmse;
    req_next.bank = cur_bank;
    req_next.addr = cur_index[BB_SC_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (issue) begin
      req_valid_q <= 1'b1;
    end else if (qr_in_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      req_q <= req_next;
    end
  end

  assign qr_in_valid = req_valid_q;
  assign qr_in_req   = req_q;

`ifndef SYNTHESIS
  // slice head holds until taken
  a_chan_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_valid && !chan_ready |=> chan_valid &&
      $stable(
      chan_data
  ) && $stable(
      chan_user
  ) && $stable(
      chan_last
  ));

  a_issue_empty :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !req_valid_q);

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_in_valid && !qr_in_ready |=> qr_in_valid && $stable(
      qr_in_req
  ));

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> bank_free[claim_bank]);

  a_open_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == CHAN_OPEN |-> streams_q >= 3'd1 && streams_q <= 3'(BB_STREAMS) &&
      index_q < subcarriers_q);

  a_take_hit :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> queue_hit);

  a_issue_group :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> group_ok);

  a_held_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_packet && !completes |-> cur_place < 3'(HELD));

  a_group_four :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == CHAN_OPEN && !eight_q |-> !group_q);

  a_bank_wait_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_wait |-> probe_start && !chan_ready && !take);
`endif

endmodule
