// Directed tests of ingest, descriptor queue, channel memory and rotation
module bb_front_tb;

  import bb_pkg::*;
  import bb_front_tb_pkg::*;

  // input cycle to lane
  localparam int unsigned VEC_LAT = BB_SLICE_LAT + BB_INGEST_LAT + BB_MEM_LAT + BB_ROT_LAT;
  localparam int unsigned QR_LAT = 40;
  localparam int unsigned SLICE_DEPTH = 2;
  // port transfer of a subcarrier's last channel beat to the QR's acceptance
  // of its matrix, when the QR is not busy: the slice and the request register
  localparam int unsigned CHAN_TO_QR = BB_SLICE_LAT + 1;
  // READY cycles past 2 N_sc after which the earlier bank holder is overdue
  localparam int unsigned OVERDUE_EXTRA = 256;
  localparam int unsigned BEAT_W = BB_BEAT_ENTRIES * 32;
  localparam int unsigned Y_W = BB_ANTENNAS * 32;

  // clock, reset, time base
  logic clk = 1'b0;
  logic rst_n;
  logic parity;
  logic [63:0] time_base;
  longint cycle = 0;

  always #5 clk = ~clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity    <= 1'b0;
      time_base <= '0;
    end else begin
      parity    <= ~parity;
      time_base <= time_base + 1'b1;
    end
  end

  // register block side
  logic                                               enable;
  bb_settings_t                                       settings;
  logic           [BB_PRIOR_WAIT_W-1:0]               prior_wait;
  logic                                               desc_push;
  bb_desc_t                                           desc;
  logic           [                2:0]               queue_count;
  bb_events_t                                         events;
  logic           [      BB_EVENTS-1:0][BB_PKT_W-1:0] event_pkt;

  // streams
  logic                                               chan_tvalid;
  logic                                               chan_tready;
  logic           [         BEAT_W-1:0]               chan_tdata;
  bb_chan_user_t                                      chan_tuser;
  logic                                               chan_tlast;
  logic                                               rx_tvalid;
  logic                                               rx_tready;
  logic           [            Y_W-1:0]               rx_tdata;
  bb_rx_user_t                                        rx_tuser;
  logic                                               rx_tlast;
  logic                                               prior_tvalid;
  logic                                               prior_tready;
  logic           [    BB_LLR_BITS-1:0]               prior_tdata;
  bb_prior_user_t                                     prior_tuser;

  // internal links
  logic                                               qr_in_valid;
  logic                                               qr_in_ready;
  bb_qr_req_t                                         qr_in_req;
  logic                                               qr_out_valid;
  bb_qr_rsp_t                                         qr_out_rsp;
  logic                                               claim;
  logic                                               claim_bank;
  bb_settings_t                                       claim_settings;
  logic                                               chan_end;
  logic                                               chan_end_bank;
  logic           [       BB_NSC_W-1:0]               chan_end_rows;
  logic           [                1:0]               bank_free;
  logic           [                1:0]               bank_ready;
  logic           [                1:0][BB_NSC_W-1:0] bank_rows;
  bb_settings_t   [                1:0]               bank_settings;
  logic           [                1:0]               bank_release;
  logic           [                1:0]               bank_data_done;
  logic                                               read_valid;
  logic                                               read_bank;
  logic           [        BB_SC_W-1:0]               read_addr;
  logic                                               vec_valid;
  bb_vec_t                                            vec;
  logic                                               mem_valid;
  bb_vec_t                                            mem_vec;
  bb_chan_row_t                                       mem_row;
  logic           [                1:0]               lane_valid;
  bb_lane_req_t                                       lane_req;

  bb_ingest u_ingest (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable             (enable),
      .settings           (settings),
      .desc_push          (desc_push),
      .desc               (desc),
      .queue_count        (queue_count),
      .time_base          (time_base),
      .cycle_parity       (parity),
      .prior_wait         (prior_wait),
      .events             (events),
      .event_pkt          (event_pkt),
      .s_axis_chan_tvalid (chan_tvalid),
      .s_axis_chan_tready (chan_tready),
      .s_axis_chan_tdata  (chan_tdata),
      .s_axis_chan_tuser  (chan_tuser),
      .s_axis_chan_tlast  (chan_tlast),
      .s_axis_rx_tvalid   (rx_tvalid),
      .s_axis_rx_tready   (rx_tready),
      .s_axis_rx_tdata    (rx_tdata),
      .s_axis_rx_tuser    (rx_tuser),
      .s_axis_rx_tlast    (rx_tlast),
      .s_axis_prior_tvalid(prior_tvalid),
      .s_axis_prior_tready(prior_tready),
      .s_axis_prior_tdata (prior_tdata),
      .s_axis_prior_tuser (prior_tuser),
      .qr_in_valid        (qr_in_valid),
      .qr_in_ready        (qr_in_ready),
      .qr_in_req          (qr_in_req),
      .claim              (claim),
      .claim_bank         (claim_bank),
      .claim_settings     (claim_settings),
      .chan_end           (chan_end),
      .chan_end_bank      (chan_end_bank),
      .chan_end_rows      (chan_end_rows),
      .bank_free          (bank_free),
      .bank_ready         (bank_ready),
      .bank_rows          (bank_rows),
      .bank_settings      (bank_settings),
      .bank_release       (bank_release),
      .bank_data_done     (bank_data_done),
      .read_valid         (read_valid),
      .read_bank          (read_bank),
      .read_addr          (read_addr),
      .vec_valid          (vec_valid),
      .vec                (vec)
  );

`ifdef BB_FRONT_REAL_QR
  localparam bit REAL_QR = 1'b1;

  bb_qr u_qr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (qr_in_valid),
      .in_ready (qr_in_ready),
      .in_req   (qr_in_req),
      .out_valid(qr_out_valid),
      .out_rsp  (qr_out_rsp)
  );
`else
  localparam bit REAL_QR = 1'b0;

  bb_front_qr_stub #(
      .LATENCY(QR_LAT)
  ) u_qr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (qr_in_valid),
      .in_ready (qr_in_ready),
      .in_req   (qr_in_req),
      .out_valid(qr_out_valid),
      .out_rsp  (qr_out_rsp)
  );
`endif

  bb_chan_mem u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .claim         (claim),
      .claim_bank    (claim_bank),
      .claim_settings(claim_settings),
      .chan_end      (chan_end),
      .chan_end_bank (chan_end_bank),
      .chan_end_rows (chan_end_rows),
      .qr_valid      (qr_out_valid),
      .qr_rsp        (qr_out_rsp),
      .bank_data_done(bank_data_done),
      .bank_release  (bank_release),
      .bank_free     (bank_free),
      .bank_ready    (bank_ready),
      .bank_rows     (bank_rows),
      .bank_settings (bank_settings),
      .read_valid    (read_valid),
      .read_bank     (read_bank),
      .read_addr     (read_addr),
      .in_valid      (vec_valid),
      .in_vec        (vec),
      .out_valid     (mem_valid),
      .out_vec       (mem_vec),
      .out_row       (mem_row)
  );

  bb_rotation u_rot (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (mem_valid),
      .in_vec    (mem_vec),
      .in_row    (mem_row),
      .lane_valid(lane_valid),
      .lane_req  (lane_req)
  );

  typedef class packet_c;

  // stimulus records
  typedef struct {
    logic [BEAT_W-1:0] data;
    bb_chan_user_t     user;
    logic              last;
  } chan_beat_t;

  typedef struct {
    logic [Y_W-1:0]         data;
    bb_rx_user_t            user;
    logic                   last;
    bit                     out;           // leaves on a lane
    bit                     not_ready;
    bit                     index_err;
    bit                     apriori_err;
    bit                     apriori_used;
    logic [BB_LLR_BITS-1:0] prior;
    bb_chan_row_t           row;
    logic [2:0]             n_streams;
    logic [15:0]            g;
    logic [BB_G_EXP_W-1:0]  g_exp;
    bb_settings_t           settings;
    logic                   lane;
    bit                     race;          // readiness follows the last QR row
    bit                     race_either;
    int                     wait_cycles;   // expected wait at the join, -1 unchecked
    longint                 port_edge;
    packet_c                pkt;
  } rx_beat_t;

  typedef struct {
    logic [BB_LLR_BITS-1:0] data;
    bb_prior_user_t         user;
  } prior_beat_t;


  // random parts over all eight antennas
  function automatic logic [Y_W-1:0] random_beat(int amp_bits);
    logic [Y_W-1:0] beat;
    for (int i = 0; i < 2 * BB_ANTENNAS; i++) begin
      int value;
      value = $urandom_range((1 << amp_bits) - 1) - (1 << (amp_bits - 1));
      beat[16*i+:16] = 16'(value);
    end
    return beat;
  endfunction

  // entries of antennas past n_rx cleared
  function automatic logic [Y_W-1:0] present(logic [Y_W-1:0] y, int unsigned n_rx);
    for (int i = n_rx; i < BB_ANTENNAS; i++) y[32*i+:32] = '0;
    return y;
  endfunction

  class packet_c;
    int unsigned id;
    int unsigned n_s;
    int unsigned n_sc;
    int unsigned n_sym;
    int unsigned n_rx;
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods;
    logic [15:0] g;
    logic [BB_G_EXP_W-1:0] g_exp;
    bit mmse;
    logic [Y_W-1:0] h[][];
    bb_settings_t settings;

    function new(int unsigned id, int unsigned n_s, int unsigned n_sc, int unsigned n_sym,
                 logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods, logic [15:0] g, int amp_bits,
                 logic [BB_G_EXP_W-1:0] g_exp = '0, int unsigned n_rx = 4, bit mmse = 0);
      this.id = id;
      this.mmse = mmse;
      this.n_rx = n_rx;
      this.n_s = n_s;
      this.n_sc = n_sc;
      this.n_sym = n_sym;
      this.mods = mods;
      this.g = g;
      this.g_exp = g_exp;
      h = new[n_sc + 4];
      for (int sc = 0; sc < n_sc + 4; sc++) begin
        h[sc] = new[4];
        for (int j = 0; j < 4; j++) h[sc][j] = random_beat(amp_bits);
      end
    endfunction

    // the QR request of a subcarrier, less its bank
    function bb_qr_req_t req(int unsigned sc);
      req = '0;
      for (int j = 0; j < n_s; j++) req.h[j] = present(h[sc][j], n_rx);
      req.n_rx = BB_NRX_W'(n_rx);
      req.n_streams = 3'(n_s);
      req.mods = mods;
      req.g = g;
      req.g_exp = g_exp;
      req.qr_mmse = mmse;
      req.addr = BB_SC_W'(sc);
    endfunction

    function bb_chan_row_t row(int unsigned sc);
      return stub_row(req(sc));
    endfunction
  endclass

  chan_beat_t            chan_q               [$];
  rx_beat_t              rx_q                 [$];
  rx_beat_t              rx_held              [$];  // accepted at the port, not yet joined
  prior_beat_t           prior_q              [$];
  rx_beat_t              expect_at            [longint];
  int                    errors = 0;
  int                    checked = 0;
  int                    rx_gap_pct = 0;
  int                    rx_stalls = 0;
  int                    chan_stalls = 0;
  bit                    rx_taken = 0;
  int                    rx_waits = 0;
  longint                last_rx_edge = 0;
  bit                    chan_hold = 0;
  logic        [Y_W-1:0] y_expect             [$];  // ingest output, absent antennas zero
  packet_c               packets              [int];
  longint                last_chan_edge = 0;
  longint                last_accept_edge = 0;
  int                    requests = 0;
  int                    pkt_requests         [int];
  int                    mmse_requests        [int];

  // claims, READY cycles, joins and skips by packet id
  longint                claim_edge           [int];
  int                    claim_bank_of        [int];
  longint                ready_cycle          [int];
  longint                first_port_edge      [int];
  longint                last_join_edge       [int];
  longint                chan_last_edge       [int];
  longint                skip_edge            [$];
  int                    skip_id              [$];

  // drivers, on the falling edge
  always @(negedge clk) begin
    chan_tvalid <= (chan_q.size() > 0) && !chan_hold;
    prior_tvalid <= prior_q.size() > 0;
    rx_tvalid <= (rx_q.size() > 0) && ((rx_tvalid && !rx_taken) || ($urandom_range(
        99
    ) >= rx_gap_pct));
    if (chan_q.size() > 0) begin
      chan_tdata <= chan_q[0].data;
      chan_tuser <= chan_q[0].user;
      chan_tlast <= chan_q[0].last;
    end
    if (rx_q.size() > 0) begin
      rx_tdata <= rx_q[0].data;
      rx_tuser <= rx_q[0].user;
      rx_tlast <= rx_q[0].last;
    end
    if (prior_q.size() > 0) begin
      prior_tdata <= prior_q[0].data;
      prior_tuser <= prior_q[0].user;
    end
  end

  // event tally
  int count_ev[string];

  task automatic clear_events();
    count_ev.delete();
    skip_edge.delete();
    skip_id.delete();
  endtask

  function automatic int ev(string name);
    return count_ev.exists(name) ? count_ev[name] : 0;
  endfunction

  // Readiness of a vector that races its channel: not ready before the last QR
  // row of its packet is written, ready from two cycles after it, and taken
  // from the flag in between.
  longint last_row_cycle[int];

  packet_c race_pkt;
  bit race_claimed = 0;
  logic race_bank;
  int race_ready = 0;
  int race_unready = 0;

  function automatic void resolve_race(ref rx_beat_t beat);
    bit ready;
    if (!last_row_cycle.exists(beat.pkt.id)) begin
      ready = 0;
    end else if (cycle >= last_row_cycle[beat.pkt.id] + 2) begin
      ready = 1;
    end else begin
      beat.race_either = 1;
      return;
    end
    beat.not_ready = !ready;
    if (ready) race_ready++;
    else race_unready++;
  endfunction

  // With the real QR the rows are taken from its writes, by the packet that
  // claimed the bank.
  bb_chan_row_t seen_row[int][int];
  int bank_pkt[2];

  function automatic bb_chan_row_t row_for(packet_c p, int sc);
    if (!REAL_QR) return p.row(sc);
    if (!seen_row.exists(p.id) || !seen_row[p.id].exists(sc)) begin
      fail($sformatf("no QR row seen for packet %0d subcarrier %0d", p.id, sc));
      return '0;
    end
    return seen_row[p.id][sc];
  endfunction

  // cycle watchdog: a hung scenario ends the run
  longint max_cycles = 200000;

  initial begin
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
  end

  always @(posedge clk) begin
    if (cycle > max_cycles) $fatal(1, "FAIL: cycle limit %0d reached", max_cycles);
  end

  // the packet id of the start beat at the head of the channel slice
  logic [BB_PKT_W-1:0] claim_id;

  assign claim_id = u_ingest.chan_head.user.pkt_id;

  // monitor and checker, on the rising edge
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (race_pkt != null && claim && claim_id == BB_PKT_W'(race_pkt.id)) begin
        race_claimed = 1;
        race_bank = claim_bank;
      end
      if (race_claimed && qr_out_valid && qr_out_rsp.bank == race_bank &&
          qr_out_rsp.addr == BB_SC_W'(race_pkt.n_sc - 1)) begin
        last_row_cycle[race_pkt.id] = cycle;
        race_claimed = 0;
      end
      if (claim) begin
        bank_pkt[claim_bank] = claim_id;
        seen_row.delete(claim_id);
        pkt_requests[claim_id]  = 0;
        mmse_requests[claim_id] = 0;
        claim_edge[claim_id] = cycle;
        claim_bank_of[claim_id] = claim_bank;
        ready_cycle.delete(claim_id);
      end
      if (qr_out_valid) seen_row[bank_pkt[qr_out_rsp.bank]][qr_out_rsp.addr] = qr_out_rsp.row;
      // a bank is READY from the second cycle after its last row is written
      if (qr_out_valid && packets.exists(bank_pkt[qr_out_rsp.bank]) &&
          qr_out_rsp.addr == BB_SC_W'(packets[bank_pkt[qr_out_rsp.bank]].n_sc - 1))
        ready_cycle[bank_pkt[qr_out_rsp.bank]] = cycle + 2;
      if (qr_in_valid && qr_in_ready) begin
        last_accept_edge = cycle;
        check_request();
      end
      if (vec_valid) begin
        if (y_expect.size() == 0) fail("ingest gave a vector that never joined");
        else if (vec.y != y_expect.pop_front()) fail("vector entries differ at the ingest output");
      end
      if (chan_tvalid && chan_tready) begin
        if (chan_q[0].last) begin
          last_chan_edge = cycle;
          chan_last_edge[chan_q[0].user.pkt_id] = cycle;
        end
        void'(chan_q.pop_front());
      end
      if (prior_tvalid && prior_tready) void'(prior_q.pop_front());
      rx_taken = rx_tvalid && rx_tready;
      if (rx_tvalid && !rx_tready) rx_stalls++;
      if (chan_tvalid && !chan_tready) chan_stalls++;
      if (rx_tvalid && rx_tready) begin
        rx_beat_t beat;
        beat = rx_q.pop_front();
        beat.port_edge = cycle;
        last_rx_edge = cycle;
        if (!first_port_edge.exists(beat.user.pkt_id)) first_port_edge[beat.user.pkt_id] = cycle;
        rx_held.push_back(beat);
      end
      // the join, where the input cycle is the edge before
      if (u_ingest.u_data.rx_valid && u_ingest.u_data.rx_ready) begin
        rx_beat_t beat;
        longint   input_cycle;
        if (rx_held.size() == 0) begin
          fail("vector joined that was never accepted at the port");
        end else begin
          beat = rx_held.pop_front();
          input_cycle = cycle - 1;
          beat.lane = parity;
          if (beat.race) resolve_race(beat);
          if (input_cycle < beat.port_edge) fail("vector joined in its port transfer cycle");
          if (input_cycle > beat.port_edge) rx_waits++;
          if (beat.wait_cycles >= 0 && input_cycle - beat.port_edge != beat.wait_cycles)
            fail($sformatf(
                 "vector sym %0d sc %0d waited %0d cycles at the join, expected %0d",
                 beat.user.symbol,
                 beat.user.subcarrier,
                 input_cycle - beat.port_edge,
                 beat.wait_cycles
                 ));
          expect_at[input_cycle+VEC_LAT] = beat;
          if (beat.out) last_join_edge[beat.pkt.id] = cycle;
          if (beat.out) y_expect.push_back(present(beat.data, beat.pkt.n_rx));
        end
      end
      if (events.not_ready) count_ev["not_ready"]++;
      if (events.framing_drop_vec) count_ev["framing_vec"]++;
      if (events.framing_drop_chan) count_ev["framing_chan"]++;
      if (events.channel_drop) count_ev["channel_drop"]++;
      if (events.deadline_miss) count_ev["deadline"]++;
      if (events.index_error) count_ev["index"]++;
      if (events.channel_length) count_ev["length"]++;
      if (events.apriori_error) count_ev["apriori"]++;
      if (events.queue_overflow) count_ev["overflow"]++;
      if (events.desc_invalid) count_ev["invalid"]++;
      if (events.packet_skipped) begin
        count_ev["skipped"]++;
        skip_edge.push_back(cycle);
        skip_id.push_back(int'(event_pkt[BB_EV_PACKET_SKIPPED]));
      end
      if (events.overrun) begin
        $error("overrun raised by the front end");
        errors++;
      end
      check_lanes();
    end
  end

  // every matrix the QR takes, against the packet that owns its bank
  function automatic void check_request();
    bb_qr_req_t exp;
    int id;
    id = bank_pkt[qr_in_req.bank];
    requests++;
    if (!packets.exists(id)) begin
      fail($sformatf("QR request for unknown packet %0d", id));
      return;
    end
    pkt_requests[id]++;
    if (qr_in_req.qr_mmse) mmse_requests[id]++;
    exp = packets[id].req(qr_in_req.addr);
    exp.bank = qr_in_req.bank;
    if (qr_in_req != exp)
      fail($sformatf(
           "QR request of packet %0d subcarrier %0d: %h, expected %h",
           id,
           qr_in_req.addr,
           qr_in_req,
           exp
           ));
  endfunction

  function automatic void fail(string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endfunction

  function automatic void check_lanes();
    rx_beat_t exp;
    if (!expect_at.exists(cycle) || !expect_at[cycle].out) begin
      if (lane_valid != 2'b00) fail("lane valid without an accepted vector");
      if (expect_at.exists(cycle)) expect_at.delete(cycle);
      return;
    end
    exp = expect_at[cycle];
    expect_at.delete(cycle);
    checked++;
    if (exp.race_either) begin
      exp.not_ready = lane_req.meta.flags.not_ready;
      if (exp.not_ready) race_unready++;
      else race_ready++;
    end
    exp.row = (exp.not_ready || exp.index_err) ? '0 : row_for(exp.pkt, exp.user.subcarrier);
    if (lane_valid != (exp.lane ? 2'b10 : 2'b01)) begin
      fail($sformatf("lane valid %b, expected lane %0d", lane_valid, exp.lane));
      return;
    end
    if (lane_req.meta.subcarrier != exp.user.subcarrier || lane_req.meta.symbol != exp.user.symbol
        || lane_req.meta.pkt_id != exp.user.pkt_id || lane_req.meta.last != exp.last)
      fail($sformatf(
           "meta sc %0d sym %0d pkt %0d last %0b, expected %0d %0d %0d %0b",
           lane_req.meta.subcarrier,
           lane_req.meta.symbol,
           lane_req.meta.pkt_id,
           lane_req.meta.last,
           exp.user.subcarrier,
           exp.user.symbol,
           exp.user.pkt_id,
           exp.last
           ));
    if (lane_req.meta.flags.not_ready != exp.not_ready ||
        lane_req.meta.flags.index_err != exp.index_err ||
        lane_req.meta.flags.apriori_err != exp.apriori_err ||
        lane_req.meta.flags.apriori_used != exp.apriori_used ||
        lane_req.meta.flags.marker || lane_req.meta.flags.reserved != 0)
      fail($sformatf(
           "flags %b, expected nr %0b ie %0b ae %0b au %0b (sc %0d sym %0d)",
           lane_req.meta.flags,
           exp.not_ready,
           exp.index_err,
           exp.apriori_err,
           exp.apriori_used,
           exp.user.subcarrier,
           exp.user.symbol
           ));
    if (lane_req.ytil != expect_ytil(
            exp.row, present(exp.data, exp.pkt.n_rx), exp.g, exp.g_exp, exp.n_streams
        ))
      fail($sformatf(
           "ytil %h, expected %h",
           lane_req.ytil,
           expect_ytil(
               exp.row, present(exp.data, exp.pkt.n_rx), exp.g, exp.g_exp, exp.n_streams
           )
           ));
    if (lane_req.r_diag != exp.row.r_diag || lane_req.r_off != exp.row.r_off ||
        lane_req.mods != exp.row.mods || lane_req.perm != exp.row.perm ||
        lane_req.zero_diag != exp.row.zero_diag)
      fail("row fields differ");
    if (lane_req.n_streams != exp.n_streams) fail("n_streams differs");
    if (lane_req.prior != exp.prior) fail("prior differs");
    if (lane_req.level_prior != expect_level_prior(exp.row, exp.prior)) fail("level prior differs");
    if (!exp.not_ready && !exp.index_err && lane_req.settings != exp.settings)
      fail("settings differ");
  endfunction

  // stimulus tasks
  task automatic push(packet_c p, logic [63:0] deadline = '1, logic [2:0] n_s_field = 0,
                      int n_rx_field = -1);
    packets[p.id] = p;
    @(negedge clk);
    desc_push <= 1'b1;
    desc.pkt_id <= BB_PKT_W'(p.id);
    desc.n_sc <= BB_NSC_W'(p.n_sc);
    desc.n_sym <= BB_NSYM_W'(p.n_sym);
    desc.n_streams <= (n_s_field != 0) ? n_s_field : 3'(p.n_s);
    desc.mods <= p.mods;
    desc.g <= p.g;
    desc.g_exp <= p.g_exp;
    desc.deadline <= deadline;
    desc.n_rx <= BB_NRX_W'((n_rx_field >= 0) ? n_rx_field : p.n_rx);
    desc.qr_mmse <= p.mmse;
    @(negedge clk);
    desc_push <= 1'b0;
  endtask

  // beats: number of beats to send, -1 for N_s x N_sc x N_rx / 4; TLAST on the
  // last one sent. sent_rx lays the beats out for another antenna count, and
  // beat flip goes out with its antenna group inverted.
  task automatic send_chan(packet_c p, int beats = -1, int id = -1, int sent_rx = -1,
                           int flip = -1);
    int groups;
    int total;
    groups = ((sent_rx < 0) ? p.n_rx : sent_rx) / BB_BEAT_ENTRIES;
    total = (beats < 0) ? p.n_s * p.n_sc * groups : beats;
    p.settings = settings;
    for (int b = 0; b < total; b++) begin
      chan_beat_t beat;
      int column;
      int group;
      column = b / groups;
      group = b % groups;
      beat.data = p.h[column/p.n_s][column%p.n_s][BEAT_W*group+:BEAT_W];
      beat.user.subcarrier = BB_SC_W'(column / p.n_s);
      beat.user.column = 2'(column % p.n_s);
      beat.user.group = 1'(group) ^ (b == flip);
      beat.user.pkt_id = BB_PKT_W'((id < 0) ? p.id : id);
      beat.last = (b == total - 1);
      chan_q.push_back(beat);
    end
  endtask

  // one vector; rows: subcarriers with a written row, -1 when the bank is not ready
  task automatic send_vec(packet_c p, int sym, int sc, bit last, int rows, bit flag = 0,
                          bit used = 0, bit err = 0, logic [BB_LLR_BITS-1:0] prior = '0,
                          int wait_cycles = -1);
    rx_beat_t beat;
    beat.data = random_beat(16);
    beat.user.subcarrier = BB_SC_W'(sc);
    beat.user.symbol = BB_SYM_W'(sym);
    beat.user.pkt_id = BB_PKT_W'(p.id);
    beat.user.apriori = flag;
    beat.last = last;
    beat.out = 1;
    beat.index_err = (sc >= p.n_sc);
    beat.not_ready = (rows < 0) || (!beat.index_err && sc >= rows);
    beat.apriori_err = err;
    beat.apriori_used = used;
    beat.prior = used ? prior : '0;
    beat.n_streams = 3'(p.n_s);
    beat.g = p.g;
    beat.g_exp = p.g_exp;
    beat.settings = p.settings;
    beat.race = (rows == -2);
    beat.wait_cycles = wait_cycles;
    beat.pkt = p;
    rx_q.push_back(beat);
  endtask

  task automatic send_drop_vec(int id, int sym, int sc, bit last = 0);
    rx_beat_t beat;
    beat.data = random_beat(16);
    beat.user.subcarrier = BB_SC_W'(sc);
    beat.user.symbol = BB_SYM_W'(sym);
    beat.user.pkt_id = BB_PKT_W'(id);
    beat.last = last;
    beat.out = 0;
    beat.wait_cycles = -1;
    rx_q.push_back(beat);
  endtask

  task automatic send_data(packet_c p, int rows, int sym_first = 0);
    for (int sym = sym_first; sym < sym_first + p.n_sym; sym++) begin
      for (int sc = 0; sc < p.n_sc; sc++) begin
        send_vec(p, sym, sc, sc == p.n_sc - 1, rows);
      end
    end
  endtask

  task automatic send_prior(int id, int sym, int sc, logic [BB_LLR_BITS-1:0] data);
    prior_beat_t beat;
    beat.data = data;
    beat.user.pkt_id = BB_PKT_W'(id);
    beat.user.symbol = BB_SYM_W'(sym);
    beat.user.subcarrier = BB_SC_W'(sc);
    prior_q.push_back(beat);
  endtask

  function automatic logic [BB_LLR_BITS-1:0] random_prior();
    logic [BB_LLR_BITS-1:0] value;
    for (int s = 0; s < BB_SLOTS; s++) value[8*s+:8] = 8'($urandom);
    return value;
  endfunction

  task automatic drain(int extra = 40);
    int guard;
    guard = 0;
    while ((chan_q.size() || rx_q.size() || rx_held.size() || prior_q.size()) && guard < 100000)
    begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000) fail("streams did not drain");
    repeat (extra) @(posedge clk);
  endtask

  task automatic wait_idle_queue(int limit = 20000);
    int guard;
    guard = 0;
    while (queue_count != 0 && guard < limit) begin
      @(posedge clk);
      guard++;
    end
    if (queue_count != 0) fail($sformatf("queue holds %0d descriptors", queue_count));
  endtask

  task automatic expect_events(string name, int count);
    if (ev(name) != count) fail($sformatf("%s events %0d, expected %0d", name, ev(name), count));
  endtask

  // one request per subcarrier, each in the packet's QR mode
  task automatic expect_requests(packet_c p);
    int seen;
    int mmse;
    seen = pkt_requests.exists(p.id) ? pkt_requests[p.id] : 0;
    mmse = mmse_requests.exists(p.id) ? mmse_requests[p.id] : 0;
    if (seen != p.n_sc)
      fail($sformatf("packet %0d: %0d QR requests, expected %0d", p.id, seen, p.n_sc));
    if (mmse != (p.mmse ? p.n_sc : 0))
      fail($sformatf("packet %0d: %0d requests in MMSE mode, expected %0d", p.id, mmse,
                     p.mmse ? p.n_sc : 0));
  endtask

  task automatic expect_no_other(string names[$]);
    foreach (count_ev[key]) begin
      bit listed;
      listed = 0;
      foreach (names[i]) if (names[i] == key) listed = 1;
      if (!listed && count_ev[key] != 0)
        fail($sformatf("unexpected %s events: %0d", key, count_ev[key]));
    end
  endtask

  task automatic wait_ready(packet_c p, int limit = 20000);
    int guard;
    guard = 0;
    while (!(ready_cycle.exists(p.id) && cycle >= ready_cycle[p.id]) && guard < limit) begin
      @(posedge clk);
      #1;
      guard++;
    end
    if (guard >= limit) fail($sformatf("bank of packet %0d never READY", p.id));
  endtask

  // the edge from which the earlier of two bank holders is overdue
  function automatic longint overdue_edge(packet_c p);
    if (!ready_cycle.exists(p.id)) begin
      fail($sformatf("packet %0d has no READY cycle", p.id));
      return cycle;
    end
    return ready_cycle[p.id] + 2 * p.n_sc + OVERDUE_EXTRA;
  endfunction

  // A start beat waits at the channel slice head, with queued beats left
  // to send, up to and including cycle last. Sampled at the falling edge,
  // so cycle + 1 is the cycle being checked.
  task automatic expect_waiting(int queued, longint last, string what);
    forever begin
      @(negedge clk);
      if (claim || bank_free != 2'b00 || chan_q.size() != queued) begin
        fail($sformatf("%s: start beat stopped waiting in cycle %0d", what, cycle + 1));
        return;
      end
      if (cycle + 1 >= last) return;
    end
  endtask

  // scenarios
  task automatic test_basic();
    packet_c p;
    packet_c q;
    packet_c r;
    longint overdue;
    $display("basic: 4x2 QPSK packet, then 4x1 and 4x4 at full rate");
    clear_events();
    p = new(1, 2, 8, 2, {3'd0, 3'd0, 3'd0, 3'd0}, 16'h0180, 12);
    push(p);
    chan_stalls = 0;
    send_chan(p);
    drain(2 * p.n_sc + 200);
    if (chan_stalls != 0) fail($sformatf("two-stream channel stalled %0d cycles", chan_stalls));
    rx_stalls = 0;
    rx_waits  = 0;
    send_data(p, p.n_sc);
    drain();
    if (rx_stalls != 0) fail($sformatf("data input stalled %0d cycles", rx_stalls));
    if (rx_waits != 0) fail($sformatf("%0d vectors waited at the join", rx_waits));
    wait_idle_queue();

    // one stream: one beat every second cycle
    q = new(8, 1, 32, 1, {3'd0, 3'd0, 3'd0, 3'd2}, 16'h0100, 16);
    push(q);
    chan_stalls = 0;
    send_chan(q);
    drain(2 * q.n_sc + 200);
    // one stall per beat after the first, less one for each slice entry
    if (chan_stalls != q.n_sc - 1 - SLICE_DEPTH)
      fail($sformatf(
           "one-stream channel stalled %0d cycles, expected %0d",
           chan_stalls,
           q.n_sc - 1 - SLICE_DEPTH
           ));
    send_data(q, q.n_sc);
    drain();
    wait_idle_queue();

    q = new(2, 1, 64, 3, {3'd0, 3'd0, 3'd0, 3'd5}, 16'h0100, 16, 3'd3);
    push(q);
    p = new(3, 4, 40, 2, {3'd5, 3'd4, 3'd2, 3'd1}, 16'h0233, 10, 3'd7);
    push(p);
    // the third channel waits for the bank of the first
    r = new(5, 3, 30, 1, {3'd0, 3'd3, 3'd5, 3'd2}, 16'h00c0, 14, 3'd1);
    push(r);
    race_pkt = r;
    send_chan(q);
    send_chan(p);
    send_chan(r);
    // its start beat waits at the slice head with the next beat behind it,
    // with both banks READY, until q is about to be overdue
    while (chan_q.size() > r.n_s * r.n_sc - SLICE_DEPTH) @(posedge clk);
    wait_ready(q);
    wait_ready(p);
    overdue = overdue_edge(q);
    if (ready_cycle[p.id] > overdue - 2)
      fail($sformatf("second bank READY from cycle %0d, after q is overdue", ready_cycle[p.id]));
    expect_waiting(r.n_s * r.n_sc - SLICE_DEPTH, overdue - 2, "third channel");
    if (bank_ready != 2'b11) fail($sformatf("banks ready %b, expected both", bank_ready));

    // q's opening vector is at the join in the cycle that ends at q's overdue
    // edge. That reaches q in time, so no channel is given up.
    @(posedge clk);
    #1;
    first_port_edge.delete(q.id);
    rx_stalls = 0;
    rx_waits  = 0;
    send_data(q, q.n_sc);
    send_data(p, p.n_sc);
    send_data(r, -2);
    drain();
    if (rx_stalls != 0) fail($sformatf("data input stalled %0d cycles", rx_stalls));
    if (rx_waits != 0) fail($sformatf("%0d vectors waited at the join", rx_waits));
    wait_idle_queue();
    if (first_port_edge[q.id] != overdue - 1)
      fail($sformatf("q's data came at edge %0d, expected %0d", first_port_edge[q.id],
                     overdue - 1));

    // the bank of q is FREE at the fourth edge after its last join
    if (!claim_edge.exists(r.id) || claim_edge[r.id] != last_join_edge[q.id] + 5 ||
        claim_bank_of[r.id] != claim_bank_of[q.id])
      fail($sformatf("third channel claimed bank %0d at edge %0d, expected bank %0d at %0d",
                     claim_bank_of[r.id], claim_edge[r.id], claim_bank_of[q.id],
                     last_join_edge[q.id] + 5));
    expect_events("not_ready", race_unready);
    expect_no_other({"not_ready"});
    race_ready   = 0;
    race_unready = 0;
  endtask

  task automatic test_give_up();
    packet_c a;
    packet_c b;
    packet_c n;
    longint  given_up;
    int      queued;
    $display("give-up: a third channel takes the earlier bank once its data is overdue");
    clear_events();
    a = new(110, 2, 4, 1, {3'd0, 3'd0, 3'd1, 3'd0}, 16'h0100, 12);
    b = new(111, 1, 3, 1, {3'd0, 3'd0, 3'd0, 3'd2}, 16'h0100, 12);
    n = new(112, 2, 4, 1, {3'd0, 3'd0, 3'd0, 3'd1}, 16'h0140, 12, 3'd1);
    push(a);
    push(b);
    push(n);
    send_chan(a);
    send_chan(b);
    send_chan(n);
    queued = n.n_s * n.n_sc - SLICE_DEPTH;
    while (chan_q.size() > queued) @(posedge clk);
    wait_ready(a);
    wait_ready(b);
    given_up = overdue_edge(a);
    if (cycle >= given_up - 2 || ready_cycle[b.id] >= given_up)
      fail("both banks not READY with the start beat waiting before a is overdue");

    // a given up at the edge it is overdue, its bank FREE two edges later
    expect_waiting(queued, given_up + 2, "give-up");
    @(negedge clk);
    if (!claim || claim_id != BB_PKT_W'(n.id) || claim_bank != claim_bank_of[a.id] ||
        bank_free != (2'b01 << claim_bank_of[a.id]))
      fail($sformatf("claim %b of packet %0d on bank %0d with banks free %b in cycle %0d",
                     claim, claim_id, claim_bank, bank_free, cycle + 1));
    repeat (2) @(posedge clk);
    if (skip_edge.size() != 1 || skip_edge[0] != given_up + 1 || skip_id[0] != a.id)
      fail($sformatf("%0d skips, expected one of packet %0d taking effect at edge %0d",
                     skip_edge.size(), a.id, given_up + 1));

    // b keeps its bank, a's vectors are not ready
    wait_ready(n);
    send_data(a, -1);
    send_data(b, b.n_sc);
    send_data(n, n.n_sc);
    drain();
    wait_idle_queue();
    expect_requests(b);
    expect_requests(n);
    expect_events("skipped", 1);
    expect_events("not_ready", a.n_sc * a.n_sym);
    expect_no_other({"skipped", "not_ready"});
  endtask

  // The later holder's bank turns READY long after the earlier one is
  // overdue, so the give-up falls in its first READY cycle. Its data then
  // comes at its QR bound and must still find its rows.
  task automatic test_give_up_late_ready();
    packet_c a;
    packet_c b;
    packet_c n;
    longint  given_up;
    longint  bound;
    $display("give-up: the later holder READY just before it, its data at the QR bound");
    clear_events();
    a = new(113, 1, 2, 1, {3'd0, 3'd0, 3'd0, 3'd2}, 16'h0100, 12);
    b = new(114, 1, 2, 1, {3'd0, 3'd0, 3'd0, 3'd1}, 16'h0100, 12);
    n = new(115, 1, 2, 1, {3'd0, 3'd0, 3'd0, 3'd3}, 16'h0140, 12, 3'd1);

    // a READY and left without data until it is overdue
    push(a);
    send_chan(a);
    wait_ready(a);
    while (cycle < overdue_edge(a)) @(posedge clk);

    // n's start beat right behind b's channel
    push(b);
    push(n);
    send_chan(b);
    send_chan(n);
    while (!(claim_edge.exists(b.id) && u_ingest.chan_valid && claim_id == BB_PKT_W'(n.id)))
      @(posedge clk);
    while (!ready_cycle.exists(b.id)) begin
      @(negedge clk);
      if (claim || bank_free != 2'b00) fail("start beat of n stopped waiting before b is READY");
    end
    given_up = ready_cycle[b.id];
    if (given_up <= overdue_edge(a)) fail("bank of b READY before a is overdue");
    expect_waiting(0, given_up + 2, "give-up at the first READY cycle of b");
    @(negedge clk);
    if (!claim || claim_id != BB_PKT_W'(n.id) || claim_bank != claim_bank_of[a.id] ||
        bank_free != (2'b01 << claim_bank_of[a.id]))
      fail($sformatf("claim %b of packet %0d on bank %0d with banks free %b in cycle %0d",
                     claim, claim_id, claim_bank, bank_free, cycle + 1));
    repeat (2) @(posedge clk);
    if (skip_edge.size() != 1 || skip_edge[0] != given_up + 1 || skip_id[0] != a.id)
      fail($sformatf("%0d skips, expected one of packet %0d taking effect at edge %0d",
                     skip_edge.size(), a.id, given_up + 1));

    // b's vectors taken at its QR bound, after the give-up
    bound = chan_last_edge[b.id] + 2 * b.n_sc + 200;
    if (cycle >= bound) fail($sformatf("QR bound of b at edge %0d already passed", bound));
    while (cycle < bound - 1) begin
      @(posedge clk);
      #1;
    end
    send_data(b, b.n_sc);
    wait_ready(n);
    send_data(n, n.n_sc);
    drain();
    wait_idle_queue();
    if (first_port_edge[b.id] != bound)
      fail($sformatf("b's data came at edge %0d, expected %0d", first_port_edge[b.id], bound));

    // b's opening vector skips a a second time
    if (skip_id.size() != 2 || skip_id[1] != a.id)
      fail($sformatf("%0d skips, expected a second one of packet %0d", skip_id.size(), a.id));
    expect_requests(b);
    expect_requests(n);
    expect_no_other({"skipped"});
  endtask

  task automatic test_framing();
    packet_c p;
    $display("framing: drops with no packet open and unknown ids");
    clear_events();
    p = new(4, 2, 4, 1, '0, 16'h0100, 12);
    // no packet open: beats that do not start one
    send_chan(p, 3);
    chan_q.pop_front();
    send_drop_vec(4, 0, 1);
    send_drop_vec(4, 1, 0);
    drain(5);
    push(p);
    // unknown id: whole channel packet and opening vector dropped
    send_chan(p, -1, 9);
    drain(5);
    send_drop_vec(9, 0, 0);
    send_drop_vec(9, 0, 1, 1);
    drain(5);
    send_chan(p);
    drain(2 * p.n_sc + 200);
    send_data(p, p.n_sc);
    drain();
    wait_idle_queue();
    expect_events("framing_chan", 2 + p.n_s * p.n_sc);
    expect_events("framing_vec", 4);
    expect_no_other({"framing_chan", "framing_vec"});
  endtask

  task automatic test_skip();
    packet_c p6;
    packet_c p7;
    $display("skip: channel 7 skips descriptor 6, data 6 not ready");
    clear_events();
    p6 = new(6, 2, 6, 1, '0, 16'h0100, 12);
    p7 = new(7, 3, 6, 2, {3'd0, 3'd2, 3'd1, 3'd0}, 16'h0100, 12);
    push(p6);
    push(p7);
    send_chan(p7);
    drain(2 * p7.n_sc + 200);
    send_data(p6, -1);
    send_data(p7, p7.n_sc);
    drain();
    wait_idle_queue();
    expect_events("skipped", 1);
    expect_events("not_ready", p6.n_sc * p6.n_sym);
    expect_no_other({"skipped", "not_ready"});
  endtask

  task automatic test_apriori();
    packet_c p;
    logic [BB_LLR_BITS-1:0] a;
    logic [BB_LLR_BITS-1:0] b;
    logic [BB_LLR_BITS-1:0] c;
    logic [BB_LLR_BITS-1:0] d;
    $display("apriori: equal, older, newer and wrapped symbols");
    clear_events();
    p = new(11, 4, 6, 2, {3'd1, 3'd5, 3'd2, 3'd5}, 16'h0100, 11, 3'd2);
    push(p);
    send_chan(p);
    drain(2 * p.n_sc + 200);
    a = random_prior();
    b = random_prior();
    c = random_prior();
    d = random_prior();
    // equal
    send_prior(p.id, 0, 0, a);
    send_vec(p, 0, 0, 0, p.n_sc, 1, 1, 0, a);
    // older beats (one from symbol 4095, one same symbol) dropped, then a join
    send_prior(p.id, 4095, 5, random_prior());
    send_prior(p.id, 0, 0, random_prior());
    send_prior(p.id, 0, 1, b);
    send_vec(p, 0, 1, 0, p.n_sc, 1, 1, 0, b);
    // unflagged vectors never wait
    send_vec(p, 0, 2, 0, p.n_sc);
    // newer beat: vector alone with error, beat held for its own vector
    send_prior(p.id, 0, 4, c);
    send_vec(p, 0, 3, 0, p.n_sc, 1, 0, 1);
    send_vec(p, 0, 4, 0, p.n_sc, 1, 1, 0, c);
    send_vec(p, 0, 5, 1, p.n_sc);
    // next symbol: a beat from the next symbol is newer
    send_prior(p.id, 1, 3, d);
    send_vec(p, 1, 0, 0, p.n_sc, 1, 0, 1);
    send_vec(p, 1, 1, 0, p.n_sc);
    send_vec(p, 1, 2, 0, p.n_sc);
    send_vec(p, 1, 3, 0, p.n_sc, 1, 1, 0, d);
    send_vec(p, 1, 4, 0, p.n_sc);
    send_vec(p, 1, 5, 1, p.n_sc);
    drain();
    wait_idle_queue();
    expect_events("apriori", 4);
    expect_no_other({"apriori"});
  endtask

  // vector handed to the port alone; returns its transfer taken_at
  task automatic send_vec_alone(packet_c p, int sym, int sc, bit last, bit flag, bit used, bit err,
                                logic [BB_LLR_BITS-1:0] prior, int wait_cycles,
                                output longint taken_at);
    send_vec(p, sym, sc, last, p.n_sc, flag, used, err, prior, wait_cycles);
    do begin
      @(posedge clk);
      #1;
    end while (rx_q.size() != 0);
    taken_at = last_rx_edge;
  endtask

  // a-priori beat offered so that the port takes it at the given taken_at
  task automatic send_prior_at(longint taken_at, int id, int sym, int sc,
                               logic [BB_LLR_BITS-1:0] data);
    if (cycle >= taken_at)
      fail($sformatf("a-priori beat due at edge %0d, now %0d", taken_at, cycle));
    while (cycle < taken_at - 1) begin
      @(posedge clk);
      #1;
    end
    send_prior(id, sym, sc, data);
  endtask

  task automatic wait_joined();
    while (rx_q.size() != 0 || rx_held.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic test_prior_wait();
    localparam int unsigned W = 3;
    packet_c p;
    longint taken_at;
    logic [BB_LLR_BITS-1:0] a;
    logic [BB_LLR_BITS-1:0] b;
    logic [BB_LLR_BITS-1:0] c;
    logic [BB_LLR_BITS-1:0] d;
    logic [BB_LLR_BITS-1:0] e;
    logic [BB_LLR_BITS-1:0] f;
    logic [BB_LLR_BITS-1:0] g;
    $display("prior wait: W = 0, W = 3 with the beat just inside and just past, no flag");
    clear_events();
    p = new(15, 2, 10, 1, '0, 16'h0100, 12);
    push(p);
    send_chan(p);
    drain(2 * p.n_sc + 200);
    a = random_prior();
    b = random_prior();
    c = random_prior();
    d = random_prior();
    e = random_prior();
    f = random_prior();
    g = random_prior();

    // W = 0: no beat, the vector goes alone at once
    prior_wait = '0;
    send_vec_alone(p, 0, 0, 0, 1, 0, 1, '0, 0, taken_at);
    wait_joined();
    // W = 0: a beat that comes with the vector is joined
    send_prior(p.id, 0, 1, a);
    send_vec_alone(p, 0, 1, 0, 1, 1, 0, a, 0, taken_at);
    wait_joined();
    // W = 0: the edge that drops an older beat is no wait, so the vector
    // is joined with its own beat at the next edge
    send_prior(p.id, 0, 1, random_prior());
    send_prior(p.id, 0, 2, b);
    send_vec_alone(p, 0, 2, 0, 1, 1, 0, b, 1, taken_at);
    wait_joined();

    // W = 3: beat taken one cycle before the limit, then at the limit
    prior_wait = 16'(W);
    send_vec_alone(p, 0, 3, 0, 1, 1, 0, c, W - 1, taken_at);
    send_prior_at(taken_at + W - 1, p.id, 0, 3, c);
    wait_joined();
    send_vec_alone(p, 0, 4, 0, 1, 1, 0, d, W, taken_at);
    send_prior_at(taken_at + W, p.id, 0, 4, d);
    wait_joined();
    // W = 3: the count has reached W, an older beat then comes and is
    // dropped without ending the wait, and the own beat follows
    send_vec_alone(p, 0, 5, 0, 1, 1, 0, e, W + 1, taken_at);
    send_prior_at(taken_at + W, p.id, 0, 4, random_prior());
    send_prior(p.id, 0, 5, e);
    wait_joined();
    // one cycle past the limit: the vector goes alone, the late beat is
    // older than the next flagged vector and is dropped
    send_vec_alone(p, 0, 6, 0, 1, 0, 1, '0, W, taken_at);
    send_prior_at(taken_at + W + 1, p.id, 0, 6, f);
    wait_joined();
    repeat (4) @(posedge clk);
    send_prior(p.id, 0, 7, g);
    send_vec(p, 0, 7, 0, p.n_sc, 1, 1, 0, g);
    wait_joined();

    // no flag: never waits, whatever W
    prior_wait = '1;
    send_vec_alone(p, 0, 8, 0, 0, 0, 0, '0, 0, taken_at);
    send_vec_alone(p, 0, 9, 1, 0, 0, 0, '0, 0, taken_at);
    drain();
    wait_idle_queue();
    prior_wait = BB_PRIOR_WAIT_RESET;
    expect_events("apriori", 5);
    expect_no_other({"apriori"});
  endtask

  // the beat at the head of the a-priori slice, held there
  task automatic expect_prior_held(packet_c p, int sym, int sc);
    bb_prior_user_t user;
    user = u_ingest.prior_head.user;
    if (!u_ingest.prior_valid || user.pkt_id != BB_PKT_W'(p.id) ||
        user.symbol != BB_SYM_W'(sym) || user.subcarrier != BB_SC_W'(sc))
      fail($sformatf("beat of packet %0d (%0d, %0d) not held at the join", p.id, sym, sc));
  endtask

  task automatic test_prior_packet();
    localparam int unsigned W = 4;
    packet_c a;
    packet_c b;
    packet_c c;
    packet_c d;
    packet_c e;
    packet_c f;
    packet_c g;
    logic [BB_LLR_BITS-1:0] prior;
    $display("prior by packet: late beat, beat of a later packet, reset, skipped packet");
    clear_events();
    prior_wait = 16'(W);
    settings.llr_extrinsic = 1'b1;

    // A's beat for (1, 2) comes after A has finished and waits for B
    a = new(100, 2, 3, 2, '0, 16'h0100, 12);
    b = new(101, 2, 3, 2, '0, 16'h0100, 12);
    push(a);
    push(b);
    send_chan(a);
    send_chan(b);
    drain(2 * b.n_sc + 200);
    for (int sc = 0; sc < a.n_sc; sc++) send_vec(a, 0, sc, sc == a.n_sc - 1, a.n_sc);
    for (int sc = 0; sc < 2; sc++) begin
      prior = random_prior();
      send_prior(a.id, 1, sc, prior);
      send_vec(a, 1, sc, 0, a.n_sc, 1, 1, 0, prior);
    end
    send_vec(a, 1, 2, 1, a.n_sc, 1, 0, 1, '0, W);
    wait_joined();
    repeat (30) @(posedge clk);
    send_prior(a.id, 1, 2, random_prior());
    repeat (10) @(posedge clk);
    expect_prior_held(a, 1, 2);
    expect_events("apriori", 1);

    // B's first flagged vector drops it as older and joins its own beat
    for (int sc = 0; sc < b.n_sc; sc++) send_vec(b, 0, sc, sc == b.n_sc - 1, b.n_sc);
    for (int sc = 0; sc < b.n_sc; sc++) begin
      prior = random_prior();
      send_prior(b.id, 1, sc, prior);
      send_vec(b, 1, sc, sc == b.n_sc - 1, b.n_sc, 1, 1, 0, prior, (sc == 0) ? 1 : -1);
    end
    drain();
    wait_idle_queue();
    expect_events("apriori", 2);

    // D's beat meets C's last vector, which goes alone, and is held for D
    c = new(102, 2, 3, 1, '0, 16'h0100, 12);
    d = new(103, 2, 3, 1, '0, 16'h0100, 12);
    push(c);
    push(d);
    send_chan(c);
    send_chan(d);
    drain(2 * d.n_sc + 200);
    for (int sc = 0; sc < 2; sc++) begin
      prior = random_prior();
      send_prior(c.id, 0, sc, prior);
      send_vec(c, 0, sc, 0, c.n_sc, 1, 1, 0, prior);
    end
    send_vec(c, 0, 2, 1, c.n_sc, 1, 0, 1);
    prior = random_prior();
    send_prior(d.id, 0, 0, prior);
    send_vec(d, 0, 0, 0, d.n_sc, 1, 1, 0, prior);
    send_vec(d, 0, 1, 0, d.n_sc);
    send_vec(d, 0, 2, 1, d.n_sc);
    drain();
    wait_idle_queue();
    expect_events("apriori", 3);
    expect_no_other({"apriori"});

    // after a reset the decoder still sends a beat of D, which is newer
    // than E's opening vector by order, and E's opening vector waits for
    // the enable with that beat at the join
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    clear_events();
    e = new(104, 2, 3, 1, '0, 16'h0100, 12);
    push(e);
    send_chan(e);
    drain(2 * e.n_sc + 200);
    send_prior(d.id, 0, 2, random_prior());
    repeat (5) @(posedge clk);
    enable = 1'b0;
    for (int sc = 0; sc < e.n_sc; sc++) begin
      prior = random_prior();
      send_prior(e.id, 0, sc, prior);
      send_vec(e, 0, sc, sc == e.n_sc - 1, e.n_sc, 1, 1, 0, prior);
    end
    repeat (20) @(posedge clk);
    expect_prior_held(d, 0, 2);
    if (rx_held.size() == 0) fail("opening vector did not wait for the enable");
    @(negedge clk);
    enable = 1'b1;
    drain();
    wait_idle_queue();
    expect_events("apriori", 1);
    expect_no_other({"apriori"});

    // G's opening vector skips F, so F's beat at the head of that join is
    // older and dropped, and G's vectors join their own beats. The drop
    // takes the first edge at the join, so the opening vector is one late.
    clear_events();
    f = new(105, 2, 3, 1, '0, 16'h0100, 12);
    g = new(106, 2, 3, 1, '0, 16'h0100, 12);
    push(f);
    push(g);
    send_chan(g);
    drain(2 * g.n_sc + 200);
    send_prior(f.id, 0, 0, random_prior());
    for (int sc = 0; sc < 2; sc++) begin
      prior = random_prior();
      send_prior(g.id, 0, sc, prior);
      send_vec(g, 0, sc, 0, g.n_sc, 1, 1, 0, prior, (sc == 0) ? 1 : -1);
    end
    send_vec(g, 0, 2, 1, g.n_sc);
    drain();
    wait_idle_queue();
    expect_events("apriori", 1);
    expect_events("skipped", 2);
    expect_no_other({"apriori", "skipped"});
    prior_wait = BB_PRIOR_WAIT_RESET;
    settings   = BB_SETTINGS_RESET;
  endtask

  task automatic test_length();
    packet_c p;
    packet_c q;
    $display("length: early TLAST with index errors, late TLAST");
    clear_events();
    p = new(12, 2, 6, 1, '0, 16'h0100, 12);
    push(p);
    send_chan(p, 7);
    drain(2 * p.n_sc + 200);
    for (int sc = 0; sc < 6; sc++) send_vec(p, 0, sc, 0, 3);
    send_vec(p, 0, 7, 1, 3);
    drain();
    wait_idle_queue();
    q = new(13, 1, 3, 1, '0, 16'h0100, 12);
    push(q);
    send_chan(q, 5);
    drain(2 * q.n_sc + 200);
    send_data(q, q.n_sc);
    drain();
    wait_idle_queue();
    expect_events("length", 2);
    expect_events("not_ready", 3);
    expect_events("index", 1);
    expect_no_other({"length", "not_ready", "index"});
  endtask

  task automatic test_channel_drop();
    packet_c p;
    packet_c q;
    $display("channel drop: data finishes first, deadline missed");
    clear_events();
    p = new(20, 2, 4, 1, '0, 16'h0100, 12);
    push(p, time_base + 30);
    send_data(p, -1);
    drain(60);
    send_chan(p);
    drain();
    wait_idle_queue();
    // the bank is still free for the next packet
    q = new(21, 2, 4, 1, '0, 16'h0100, 12);
    push(q);
    send_chan(q);
    drain(2 * q.n_sc + 200);
    send_data(q, q.n_sc);
    drain();
    wait_idle_queue();
    expect_events("channel_drop", 1);
    expect_events("deadline", 1);
    expect_events("not_ready", 4);
    expect_no_other({"channel_drop", "deadline", "not_ready"});
  endtask

  task automatic test_early_data();
    packet_c p;
    $display("early data: vectors before the bank is ready, at full rate with gaps");
    clear_events();
    // data finishes while the bank still fills; the bank waits for its rows
    p = new(31, 2, 100, 1, '0, 16'h0100, 12);
    push(p);
    send_chan(p);
    repeat (3) @(posedge clk);
    send_data(p, -1);
    drain();
    wait_idle_queue();
    expect_events("not_ready", p.n_sc);
    clear_events();
    p = new(30, 2, 200, 2, '0, 16'h0100, 12);
    push(p);
    race_pkt = p;
    send_chan(p);
    repeat (150) @(posedge clk);
    rx_gap_pct = 30;
    send_data(p, -2);
    drain();
    rx_gap_pct = 0;
    wait_idle_queue();
    if (race_ready == 0 || race_unready == 0)
      fail($sformatf("race gave %0d ready and %0d not ready", race_ready, race_unready));
    expect_events("not_ready", race_unready);
    expect_no_other({"not_ready"});
  endtask

  task automatic test_push_errors();
    packet_c p;
    packet_c q;
    $display("push errors: invalid field and full queue");
    clear_events();
    p = new(40, 2, 4, 1, '0, 16'h0100, 12);
    push(p, '1, 3'd5);
    // code 5 is taken, codes 6 and 7 are refused on a present stream only
    q = new(41, 2, 4, 1, {3'd7, 3'd6, 3'd0, 3'd5}, 16'h0100, 12, 3'd7);
    push(q);
    q = new(42, 2, 4, 1, {3'd0, 3'd0, 3'd6, 3'd5}, 16'h0100, 12);
    push(q);
    q = new(43, 1, 4, 1, {3'd0, 3'd0, 3'd0, 3'd7}, 16'h0100, 12);
    push(q);
    repeat (3) @(posedge clk);
    if (queue_count != 1) fail($sformatf("queue count %0d, expected 1", queue_count));
    for (int i = 0; i < 4; i++) push(p);
    // invalid and full at once
    push(q);
    repeat (3) @(posedge clk);
    if (queue_count != 4) fail($sformatf("queue count %0d, expected 4", queue_count));
    expect_events("invalid", 4);
    expect_events("overflow", 2);
    expect_no_other({"invalid", "overflow"});
  endtask

  task automatic test_eight();
    packet_c p;
    packet_c q;
    packet_c r;
    $display("eight antennas: 8x1 at full rate, 8x2 and 8x4, with 4-antenna packets between");
    clear_events();
    // two beats a matrix: the QR never holds the input off
    p = new(70, 1, 40, 1, {3'd0, 3'd0, 3'd0, 3'd2}, 16'h0100, 16, 3'd0, 8);
    push(p);
    chan_stalls = 0;
    send_chan(p);
    drain(2 * p.n_sc + 200);
    if (chan_stalls != 0) fail($sformatf("8x1 channel stalled %0d cycles", chan_stalls));
    $display("eight antennas: last channel beat to QR acceptance in %0d cycles",
             last_accept_edge - last_chan_edge);
    if (last_accept_edge - last_chan_edge != CHAN_TO_QR)
      fail($sformatf(
           "last channel beat to QR acceptance %0d cycles, expected %0d",
           last_accept_edge - last_chan_edge,
           CHAN_TO_QR
           ));
    rx_stalls = 0;
    send_data(p, p.n_sc);
    drain();
    if (rx_stalls != 0) fail($sformatf("data input stalled %0d cycles", rx_stalls));
    wait_idle_queue();

    q = new(71, 2, 24, 2, {3'd0, 3'd0, 3'd3, 3'd1}, 16'h0233, 12, 3'd2, 8);
    r = new(72, 4, 16, 1, {3'd5, 3'd4, 3'd2, 3'd1}, 16'h0180, 10, 3'd1, 8);
    push(q);
    push(r);
    chan_stalls = 0;
    send_chan(q);
    send_chan(r);
    drain(2 * r.n_sc + 200);
    if (chan_stalls != 0) fail($sformatf("8x2 and 8x4 channels stalled %0d cycles", chan_stalls));
    send_data(q, q.n_sc);
    send_data(r, r.n_sc);
    drain();
    wait_idle_queue();

    // 4 and 8 antennas in the two banks at once
    p = new(73, 3, 12, 2, {3'd0, 3'd1, 3'd2, 3'd3}, 16'h0100, 12, 3'd0, 4);
    q = new(74, 3, 12, 2, {3'd0, 3'd3, 3'd2, 3'd1}, 16'h0100, 12, 3'd0, 8);
    push(p);
    push(q);
    send_chan(p);
    send_chan(q);
    drain(2 * q.n_sc + 200);
    send_data(p, p.n_sc);
    send_data(q, q.n_sc);
    drain();
    wait_idle_queue();
    expect_no_other({"none"});
  endtask

  task automatic test_group();
    packet_c p;
    packet_c q;
    int unready;
    $display("antenna group: wrong groups and early and late TLAST with eight antennas");
    clear_events();
    unready = 0;
    // a 4-antenna source to an 8-antenna descriptor: beat 1 ends the packet, nothing kept
    p = new(75, 2, 5, 1, '0, 16'h0100, 12, 3'd0, 8);
    push(p);
    send_chan(p, -1, -1, 4);
    drain(2 * p.n_sc + 200);
    send_data(p, 0);
    unready += p.n_sc * p.n_sym;
    drain();
    wait_idle_queue();

    // group 0 in place of 1 at beat 7, subcarrier 3 of an 8x1 packet: three kept
    p = new(76, 1, 6, 2, '0, 16'h0100, 12, 3'd0, 8);
    push(p);
    send_chan(p, -1, -1, -1, 7);
    drain(2 * p.n_sc + 200);
    send_data(p, 3);
    unready += (p.n_sc - 3) * p.n_sym;
    drain();
    wait_idle_queue();

    // group 1 at the first beat of subcarrier 2 of a 4x2 packet: two kept
    p = new(77, 2, 5, 1, '0, 16'h0100, 12);
    push(p);
    send_chan(p, -1, -1, -1, 4);
    drain(2 * p.n_sc + 200);
    send_data(p, 2);
    unready += (p.n_sc - 2) * p.n_sym;
    drain();
    wait_idle_queue();

    // the wrong group on the TLAST beat itself, and the next packet right behind
    p = new(78, 2, 4, 1, '0, 16'h0100, 12, 3'd0, 8);
    q = new(79, 1, 4, 1, '0, 16'h0100, 12, 3'd0, 8);
    push(p);
    push(q);
    send_chan(p, -1, -1, -1, 15);
    send_chan(q);
    drain(2 * q.n_sc + 200);
    send_data(p, 3);
    send_data(q, q.n_sc);
    unready += (p.n_sc - 3) * p.n_sym;
    drain();
    wait_idle_queue();

    // early TLAST on group 0 of subcarrier 2, column 1: two kept
    p = new(81, 2, 4, 1, '0, 16'h0100, 12, 3'd0, 8);
    push(p);
    send_chan(p, 11);
    drain(2 * p.n_sc + 200);
    send_data(p, 2);
    unready += (p.n_sc - 2) * p.n_sym;
    drain();
    wait_idle_queue();

    // late TLAST: all three kept, three more beats dropped
    p = new(82, 1, 3, 1, '0, 16'h0100, 12, 3'd0, 8);
    push(p);
    send_chan(p, 9);
    drain(2 * p.n_sc + 200);
    send_data(p, p.n_sc);
    drain();
    wait_idle_queue();

    expect_events("length", 6);
    expect_events("not_ready", unready);
    expect_no_other({"length", "not_ready"});
  endtask

  task automatic test_reset_half_column();
    packet_c p;
    packet_c q;
    int remaining;
    $display("reset after the first half-column of an 8x1 packet, source running");
    clear_events();
    p = new(80, 1, 6, 1, '0, 16'h0100, 12, 3'd0, 8);
    push(p);
    send_chan(p);
    do begin
      @(posedge clk);
      #1;
    end while (chan_q.size() == 2 * p.n_sc);
    @(negedge clk);
    rst_n = 1'b0;
    chan_hold = 1;
    repeat (3) @(negedge clk);
    expect_at.delete();
    rx_held.delete();
    y_expect.delete();
    clear_events();
    remaining = chan_q.size();
    if (chan_q[0].user.group != 1'b1 || chan_q[0].user.subcarrier != 0)
      fail("reset did not fall after the first half-column");
    rst_n = 1'b1;
    // the same id again, queued before the rest of the old packet comes in
    q = new(80, 1, 6, 1, '0, 16'h0140, 12, 3'd1, 8);
    push(q);
    chan_hold = 0;
    send_chan(q);
    drain(2 * q.n_sc + 200);
    send_data(q, q.n_sc);
    drain();
    wait_idle_queue();
    expect_events("framing_chan", remaining);
    expect_no_other({"framing_chan"});
  endtask

  task automatic test_nrx_codes();
    packet_c p;
    packet_c q;
    int codes[$] = '{0, 1, 2, 3, 5, 6, 7, 9, 12, 15};
    $display("antenna count codes: all but 4 and 8 refused");
    clear_events();
    p = new(83, 2, 3, 1, '0, 16'h0100, 12, 3'd0, 8);
    q = new(84, 1, 3, 1, '0, 16'h0100, 12, 3'd0, 4);
    foreach (codes[i]) push(p, '1, 3'd0, codes[i]);
    repeat (3) @(posedge clk);
    if (queue_count != 0) fail($sformatf("queue count %0d, expected 0", queue_count));
    push(p);
    push(q);
    repeat (3) @(posedge clk);
    if (queue_count != 2) fail($sformatf("queue count %0d, expected 2", queue_count));
    send_chan(p);
    send_chan(q);
    drain(2 * p.n_sc + 200);
    send_data(p, p.n_sc);
    send_data(q, q.n_sc);
    drain();
    wait_idle_queue();
    expect_events("invalid", codes.size());
    expect_no_other({"invalid"});
  endtask

  task automatic test_qr_mode();
    packet_c p;
    packet_c q;
    packet_c r;
    packet_c s;
    packet_c t;
    packet_c u;
    int queued;
    $display("QR mode: both banks in different modes, pushes while the other bank is in use");
    clear_events();

    // a zero-forcing and an MMSE packet held in the two banks at once
    q = new(91, 3, 8, 2, {3'd0, 3'd2, 3'd0, 3'd4}, 16'h0100, 12, 3'd0, 8, 0);
    p = new(90, 2, 10, 1, {3'd0, 3'd0, 3'd5, 3'd1}, 16'h0180, 12, 3'd1, 4, 1);
    push(q);
    push(p);
    send_chan(q);
    send_chan(p);
    drain(2 * p.n_sc + 200);
    if (bank_ready != 2'b11) fail($sformatf("banks ready %b, expected both", bank_ready));
    send_data(q, q.n_sc);
    send_data(p, p.n_sc);
    drain();
    wait_idle_queue();
    expect_requests(q);
    expect_requests(p);

    // A 4x1 start beat completes its subcarrier, so its request takes the
    // mode from the queue while the context still holds the other mode.
    r = new(92, 1, 6, 1, {3'd0, 3'd0, 3'd0, 3'd3}, 16'h0100, 12, 3'd0, 4, 0);
    s = new(93, 1, 6, 1, {3'd0, 3'd0, 3'd0, 3'd2}, 16'h0100, 12, 3'd0, 4, 1);
    push(r);
    send_chan(r);
    wait_ready(r);
    push(s);
    send_chan(s);
    wait_ready(s);

    // t waits for the bank of r, and u is pushed while t fills. The data of
    // r and then s comes before either is overdue, so no channel is given up.
    t = new(94, 4, 5, 1, {3'd5, 3'd1, 3'd0, 3'd3}, 16'h0200, 10, 3'd2, 8, 0);
    u = new(95, 2, 7, 1, {3'd0, 3'd0, 3'd1, 3'd1}, 16'h0100, 12, 3'd0, 4, 1);
    push(t);
    send_chan(t);
    queued = t.n_s * t.n_sc * t.n_rx / BB_BEAT_ENTRIES - SLICE_DEPTH;
    while (chan_q.size() > queued) @(posedge clk);
    expect_waiting(queued, cycle + 20, "channel of t");
    if (cycle >= overdue_edge(r) - 2) fail("data of r not sent before r is overdue");
    send_data(r, r.n_sc);
    while (!(claim && claim_id == BB_PKT_W'(t.id))) @(posedge clk);
    if (claim_bank != claim_bank_of[r.id]) fail("channel of t did not take the bank of r");
    @(negedge clk);
    push(u);
    send_chan(u);
    repeat (20) @(posedge clk);
    if (cycle >= overdue_edge(s) - 2) fail("data of s not sent before s is overdue");
    send_data(s, s.n_sc);
    drain(2 * u.n_sc + 200);
    send_data(t, t.n_sc);
    send_data(u, u.n_sc);
    drain();
    wait_idle_queue();
    expect_requests(r);
    expect_requests(s);
    expect_requests(t);
    expect_requests(u);
    if (claim_bank_of[u.id] != claim_bank_of[s.id]) fail("channel of u did not take the bank of s");

    // the push checks do not look at the mode
    p = new(96, 2, 3, 1, '0, 16'h0100, 12, 3'd0, 4, 1);
    push(p, '1, 3'd5);
    push(p, '1, 3'd0, 6);
    repeat (3) @(posedge clk);
    if (queue_count != 0) fail($sformatf("queue count %0d, expected 0", queue_count));
    push(p);
    repeat (3) @(posedge clk);
    if (queue_count != 1) fail($sformatf("queue count %0d, expected 1", queue_count));
    send_chan(p);
    drain(2 * p.n_sc + 200);
    send_data(p, p.n_sc);
    drain();
    wait_idle_queue();
    expect_requests(p);
    expect_events("invalid", 2);
    expect_no_other({"invalid"});
  endtask

  task automatic test_reset();
    packet_c p;
    int remaining;
    $display("reset: the block is reset mid-packet, the sources are not");
    p = new(60, 2, 20, 1, '0, 16'h0100, 12);
    push(p);
    send_chan(p);
    repeat (12) @(posedge clk);
    send_data(p, -1);
    repeat (6) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    expect_at.delete();
    rx_held.delete();
    y_expect.delete();
    clear_events();
    remaining = chan_q.size() + rx_q.size();
    rx_q.delete();
    for (int sc = 5; sc < p.n_sc; sc++) send_drop_vec(p.id, 0, sc, sc == p.n_sc - 1);
    remaining = chan_q.size();
    rst_n = 1'b1;
    drain();
    if (queue_count != 0) fail("queue not empty after reset");
    expect_events("framing_chan", remaining);
    expect_events("framing_vec", p.n_sc - 5);
    expect_no_other({"framing_chan", "framing_vec"});
  endtask

  initial begin
    rst_n = 1'b0;
    enable = 1'b1;
    settings = BB_SETTINGS_RESET;
    prior_wait = BB_PRIOR_WAIT_RESET;
    desc_push = 1'b0;
    desc = '0;
    chan_tvalid = 1'b0;
    rx_tvalid = 1'b0;
    prior_tvalid = 1'b0;
    $display("QR: %s", REAL_QR ? "sorted QR" : "stand-in");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    test_basic();
    test_give_up();
    test_give_up_late_ready();
    test_reset();
    settings = '{
        apriori_scale: 3'd1,
        clip: 7'd100,
        llr_shift: 4'd3,
        llr_extrinsic: 1'b1,
        norm_linf: 1'b1
    };
    test_framing();
    test_skip();
    settings = BB_SETTINGS_RESET;
    test_apriori();
    test_prior_wait();
    test_prior_packet();
    test_length();
    test_channel_drop();
    test_early_data();
    test_eight();
    test_group();
    test_reset_half_column();
    test_nrx_codes();
    test_qr_mode();
    test_push_errors();

    if (checked < 100) fail($sformatf("only %0d vectors checked", checked));
    if (requests < 100) fail($sformatf("only %0d QR requests checked", requests));
    if (errors != 0) $fatal(1, "FAIL: %0d errors, %0d vectors checked", errors, checked);
    $display("PASS: %0d vectors and %0d QR requests checked", checked, requests);
    $finish;
  end

endmodule
