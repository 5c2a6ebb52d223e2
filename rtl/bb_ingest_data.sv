// Data input
//
// Takes vectors and a-priori beats from the heads of their input slices. It
// frames the vectors by packet id against the descriptor queue, joins a
// flagged vector with a beat of its own packet in (symbol, subcarrier) order,
// or alone once it has waited PRIOR_WAIT cycles with no beat, and checks each
// joined vector against N_sc and the state of its bank in the join cycle.
// A beat of another packet counts as newer when the queue holds that packet
// ahead of the data side, and as older otherwise. The queue leaves out the
// descriptors that a waiting opening vector skips, and it also hears of that
// vector for its bank and eviction rules.
// Entries of antennas past the packet's N_rx are zeroed at the join.
// Every joined vector leaves two cycles later as a bb_vec_t, in the lane
// given by the cycle parity, and its channel-memory read leaves one cycle
// ahead of it so that the memory can register the read.
module bb_ingest_data #(
    parameter bb_pkg::bb_cfg_t CFG = bb_pkg::BB_CFG_PRODUCT,
    parameter type vec_t = bb_pkg::bb_vec_t,
    parameter type desc_t = bb_pkg::bb_desc_t,
    localparam int unsigned NSC_W = bb_pkg::BB_NSC_W,
    localparam int unsigned PKT_W = bb_pkg::BB_PKT_W,
    localparam int unsigned TAG_W = $clog2(2 * CFG.desc_depth),
    localparam int unsigned Y_W = CFG.antennas * 2 * bb_pkg::BB_SAMPLE_W
) (
    input logic clk,
    // the assertions use rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                               enable,
    input logic                               cycle_parity,
    input logic [bb_pkg::BB_PRIOR_WAIT_W-1:0] prior_wait,

    // received vectors, head of the input slice
    input  logic                          rx_valid,
    output logic                          rx_ready,
    input  logic                [Y_W-1:0] rx_data,
    input  bb_pkg::bb_rx_user_t           rx_user,
    input  logic                          rx_last,

    // a-priori LLRs, head of the input slice
    input  logic                                             prior_valid,
    output logic                                             prior_ready,
    input  logic                   [bb_pkg::BB_LLR_BITS-1:0] prior_data,
    input  bb_pkg::bb_prior_user_t                           prior_user,

    // descriptor queue
    output logic  [PKT_W-1:0] probe_id,
    input  logic              queue_ahead,
    input  logic              queue_hit,
    // the deadline belongs to the queue
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t             queue_hit_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              queue_hit_has_bank,
    input  logic              queue_hit_bank,
    input  logic  [TAG_W-1:0] queue_hit_tag,
    output logic              take,
    input  logic              queue_open_has_bank,
    input  logic              queue_open_bank,
    input  logic  [TAG_W-1:0] queue_open_tag,
    output logic              finish,
    output logic              release_valid,
    output logic  [TAG_W-1:0] release_tag,
    output logic              probe_open,
    input  logic              prior_ahead_hit,

    // channel memory status
    input logic                 [1:0]            bank_ready,
    input logic                 [1:0][NSC_W-1:0] bank_rows,
    input bb_pkg::bb_settings_t [1:0]            bank_settings,

    // vector pipeline, the read one cycle ahead of its vector
    output logic                       read_valid,
    output logic                       read_bank,
    output logic [bb_pkg::BB_SC_W-1:0] read_addr,
    output logic                       vec_valid,
    output vec_t                       vec,

    // events
    output logic             ev_framing_drop,
    output logic [PKT_W-1:0] ev_framing_pkt,
    output logic             ev_apriori_error,
    output logic [PKT_W-1:0] ev_apriori_pkt,
    output logic             ev_not_ready,
    output logic             ev_index_error,
    output logic [PKT_W-1:0] ev_vector_pkt
);

  import bb_pkg::*;

  // open packet
  logic                 open_q;
  logic [    NSC_W-1:0] subcarriers_q;
  logic [BB_NSYM_W-1:0] last_symbol_q;
  logic [BB_NSYM_W-1:0] symbols_q;
  logic [          2:0] streams_q;
  logic [   BB_G_W-1:0] g_q;
  logic [BB_G_EXP_W-1:0] g_exp_q;
  logic [    PKT_W-1:0] pkt_q;
  logic                 eight_q;

  // framing
  logic                 start_vec;
  logic                 opening;
  logic                 in_packet;
  logic                 drop;
  logic                 accept;
  logic                 beat;

  assign probe_id = rx_user.pkt_id;
  assign start_vec = (rx_user.symbol == '0) && (rx_user.subcarrier == '0);
  assign opening = !open_q && start_vec && enable && queue_ahead && queue_hit;
  assign in_packet = open_q || opening;
  assign drop = !open_q && (!start_vec || (enable && queue_ahead && !queue_hit));

  // an opening vector at the join, whatever the enable and the a-priori beat
  assign probe_open = rx_valid && !open_q && start_vec;

  // a-priori order, symbol difference as signed 12 bits
  logic                flagged;
  logic [   PKT_W-1:0] vector_pkt;
  logic                same_pkt;
  logic [BB_SYM_W-1:0] symbol_diff;
  logic                order_equal;
  logic                order_older;
  logic                prior_equal;
  logic                prior_older;
  logic                vector_go;

  assign flagged = rx_user.apriori;
  assign vector_pkt = open_q ? pkt_q : rx_user.pkt_id;
  assign same_pkt = (prior_user.pkt_id == vector_pkt);
  assign symbol_diff = prior_user.symbol - rx_user.symbol;
  assign order_equal = (symbol_diff == '0) && (prior_user.subcarrier == rx_user.subcarrier);
  assign order_older = symbol_diff[BB_SYM_W-1] ||
      ((symbol_diff == '0) && (prior_user.subcarrier < rx_user.subcarrier));

  // A beat of another packet is newer if the data side has still to reach
  // that packet's descriptor. Otherwise its packet is finished or unknown.
  assign prior_equal = same_pkt && order_equal;
  assign prior_older = same_pkt ? order_older : !prior_ahead_hit;

  // bounded wait for the a-priori beat
  // The count runs at every edge where the flagged vector is at the join and
  // no beat is, also while it waits for its descriptor, and stops at W. We
  // compare with >= so that lowering W below a running count still ends the
  // wait at the next edge.
  logic                       prior_waiting;
  logic                       wait_over;
  logic [BB_PRIOR_WAIT_W-1:0] wait_q;

  assign prior_waiting = rx_valid && flagged && !prior_valid;
  assign wait_over = (wait_q >= prior_wait);

  assign vector_go = in_packet && (!flagged || (prior_valid && !prior_older) ||
                                   (!prior_valid && wait_over));

  assign rx_ready = drop || vector_go;
  assign prior_ready = rx_valid && in_packet && flagged && (prior_equal || prior_older);

  assign beat = rx_valid && rx_ready;
  assign accept = beat && in_packet;
  assign take = accept && opening;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (beat) begin
      wait_q <= '0;
    end else if (prior_waiting && !wait_over) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  logic joined;
  logic prior_missed;
  logic prior_dropped;
  logic prior_timeout;

  assign joined = accept && flagged && prior_valid && prior_equal;
  assign prior_missed = accept && flagged && !joined;
  assign prior_dropped = prior_valid && prior_ready && prior_older;
  assign prior_timeout = accept && flagged && !prior_valid;

  // packet context for this vector
  logic [ NSC_W-1:0] cur_subcarriers;
  logic [       2:0] cur_streams;
  logic [BB_G_W-1:0] cur_g;
  logic [BB_G_EXP_W-1:0] cur_g_exp;
  logic [ PKT_W-1:0] cur_pkt;
  logic              cur_eight;
  logic              cur_has_bank;
  logic              cur_bank;
  logic [ TAG_W-1:0] cur_tag;
  logic              cur_last_symbol;

  always_comb begin
    if (open_q) begin
      cur_subcarriers = subcarriers_q;
      cur_streams     = streams_q;
      cur_g           = g_q;
      cur_g_exp       = g_exp_q;
      cur_pkt         = pkt_q;
      cur_eight       = eight_q;
      cur_has_bank    = queue_open_has_bank;
      cur_bank        = queue_open_bank;
      cur_tag         = queue_open_tag;
      cur_last_symbol = (symbols_q == last_symbol_q);
    end else begin
      cur_subcarriers = queue_hit_desc.n_sc;
      cur_streams     = queue_hit_desc.n_streams;
      cur_g           = queue_hit_desc.g;
      cur_g_exp       = queue_hit_desc.g_exp;
      cur_pkt         = queue_hit_desc.pkt_id;
      cur_eight       = (queue_hit_desc.n_rx == BB_NRX_8);
      cur_has_bank    = queue_hit_has_bank;
      cur_bank        = queue_hit_bank;
      cur_tag         = queue_hit_tag;
      cur_last_symbol = (queue_hit_desc.n_sym == BB_NSYM_W'(1));
    end
  end

  assign finish = accept && rx_last && cur_last_symbol;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= 1'b0;
      subcarriers_q <= '0;
      last_symbol_q <= '0;
      symbols_q     <= '0;
      streams_q     <= '0;
      g_q           <= '0;
      g_exp_q       <= '0;
      pkt_q         <= '0;
      eight_q       <= 1'b0;
    end else begin
      if (take) begin
        open_q        <= 1'b1;
        subcarriers_q <= queue_hit_desc.n_sc;
        last_symbol_q <= queue_hit_desc.n_sym - 1'b1;
        symbols_q     <= '0;
        streams_q     <= queue_hit_desc.n_streams;
        g_q           <= queue_hit_desc.g;
        g_exp_q       <= queue_hit_desc.g_exp;
        pkt_q         <= queue_hit_desc.pkt_id;
        eight_q       <= (queue_hit_desc.n_rx == BB_NRX_8);
      end
      if (accept && rx_last) begin
        symbols_q <= take ? BB_NSYM_W'(1) : symbols_q + 1'b1;
      end
      if (finish) begin
        open_q <= 1'b0;
      end
    end
  end

  // readiness, from the bank state of the join cycle
  logic index_err;
  logic bank_ok;
  logic in_rows;

  assign index_err = {1'b0, rx_user.subcarrier} >= cur_subcarriers;
  assign bank_ok = cur_has_bank && bank_ready[cur_bank];
  assign in_rows = {1'b0, rx_user.subcarrier} < bank_rows[cur_bank];

  // stage 1: capture
  logic             valid_1q;
  vec_t             vec_1q;
  logic             finish_1q;
  logic [TAG_W-1:0] tag_1q;
  vec_t             vec_in;

  always_comb begin
    vec_in = '0;
    vec_in.y = rx_data;
    if (!cur_eight) begin
      vec_in.y[BB_ANTENNAS-1:BB_BEAT_ENTRIES] = '0;
    end
    vec_in.prior = joined ? prior_data : '0;
    vec_in.meta.subcarrier = rx_user.subcarrier;
    vec_in.meta.symbol = rx_user.symbol;
    vec_in.meta.pkt_id = rx_user.pkt_id;
    vec_in.meta.last = rx_last;
    vec_in.meta.flags.apriori_err = prior_missed;
    vec_in.meta.flags.apriori_used = joined;
    vec_in.meta.flags.index_err = index_err;
    vec_in.meta.flags.not_ready = !bank_ok || (!index_err && !in_rows);
    vec_in.read_en = bank_ok && !index_err && in_rows;
    vec_in.settings = bank_settings[cur_bank];
    vec_in.n_streams = cur_streams;
    vec_in.g = cur_g;
    vec_in.g_exp = cur_g_exp;
    vec_in.bank = cur_bank;
    vec_in.lane = cycle_parity;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1q  <= 1'b0;
      finish_1q <= 1'b0;
    end else begin
      valid_1q  <= accept;
      finish_1q <= finish;
    end
  end

  always_ff @(posedge clk) begin
    vec_1q <= vec_in;
    tag_1q <= cur_tag;
  end

  // early read, one cycle ahead of the vector
  assign read_valid = valid_1q && vec_1q.read_en;
  assign read_bank  = vec_1q.bank;
  assign read_addr  = vec_1q.meta.subcarrier;

  // stage 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_valid     <= 1'b0;
      release_valid <= 1'b0;
    end else begin
      vec_valid     <= valid_1q;
      release_valid <= finish_1q;
    end
  end

  always_ff @(posedge clk) begin
    vec         <= vec_1q;
    release_tag <= tag_1q;
  end

  // events, at the join or at the drop of an older a-priori beat
  assign ev_framing_drop  = rx_valid && drop;
  assign ev_framing_pkt   = rx_user.pkt_id;
  assign ev_apriori_error = prior_missed || prior_dropped;
  assign ev_apriori_pkt   = cur_pkt;
  assign ev_not_ready     = accept && vec_in.meta.flags.not_ready;
  assign ev_index_error   = accept && index_err;
  assign ev_vector_pkt    = rx_user.pkt_id;

`ifndef SYNTHESIS
  // slice heads hold until taken
  a_rx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && !rx_ready |=> rx_valid &&
      $stable(
      rx_data
  ) && $stable(
      rx_user
  ) && $stable(
      rx_last
  ));

  a_prior_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_valid && !prior_ready |=> prior_valid &&
      $stable(
      prior_data
  ) && $stable(
      prior_user
  ));

  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_waiting && in_packet && !wait_over |-> !beat);

  a_timeout_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_timeout |-> wait_q >= prior_wait);

  a_drop_is_no_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) prior_dropped |-> !accept);

  a_unflagged_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && in_packet && !flagged |-> accept);

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##2 vec_valid);

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) vec_valid |-> $past(accept, 2));

  a_lane_parity :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##2 vec.lane == $past(
      cycle_parity, 2
  ));

  a_join_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      prior_valid && prior_ready && !prior_older |-> accept && joined);

  a_read_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_valid && vec.read_en |-> !vec.meta.flags.not_ready && !vec.meta.flags.index_err);

  // a-priori beats by packet
  a_join_own_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      joined |-> prior_user.pkt_id == (open_q ? pkt_q : rx_user.pkt_id));

  a_later_packet_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && in_packet && flagged && prior_valid && prior_ahead_hit &&
      (prior_user.pkt_id != (open_q ? pkt_q : rx_user.pkt_id)) |->
      accept && !prior_ready && vec_in.meta.flags.apriori_err && ev_apriori_error);

  a_other_packet_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && in_packet && flagged && prior_valid && !prior_ahead_hit &&
      (prior_user.pkt_id != (open_q ? pkt_q : rx_user.pkt_id)) |->
      prior_ready && !accept && ev_apriori_error);

  a_held_while_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !in_packet |-> !prior_ready);

  a_take_probed :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> probe_open);
`endif

endmodule
