// Directed testbench of the LLR output, checked against a queue model
module bb_output_tb;
  import bb_pkg::*;

  localparam int unsigned SLOTS = 65;
  localparam int unsigned LANE_TO_OUT = 3;
  localparam int unsigned LANE_AFTER_INPUT = BB_LATENCY - BB_OUT_LAT;
  localparam int unsigned USER_W = 104;
  localparam int unsigned COUNT_MAX = 32'hFFFF_FFFF;
  localparam int unsigned MARKER_STATE_W = 136;

  typedef struct {
    bit          marker;
    bit [319:0]  data;
    bit [103:0]  user;
    bit          last;
    // marker fields, kept apart so that extension can rebuild data and user
    int unsigned count;
    bit [7:0]    first_pkt;
    bit [11:0]   first_symbol;
    bit [7:0]    last_pkt;
    bit [11:0]   last_symbol;
    bit [63:0]   stamp;
  } beat_t;

  typedef struct {
    bit         valid;
    bit [319:0] llr;
    bit [7:0]   pkt;
    bit [11:0]  symbol;
    bit [11:0]  subcarrier;
    bit [3:0]   flags;       // not ready, index error, a-priori error, a-priori used
    bit         last;
    bit [63:0]  stamp;
  } vec_t;

  logic                           clk;
  logic                           rst_n;
  logic                           lane0_valid;
  logic                           lane1_valid;
  bb_lane_rsp_t                   lane0_rsp;
  bb_lane_rsp_t                   lane1_rsp;
  logic         [  BB_TIME_W-1:0] time_base;
  logic                           tvalid;
  logic                           tready;
  logic         [BB_LLR_BITS-1:0] tdata;
  bb_llr_user_t                   tuser;
  logic                           tlast;
  logic                           overrun_event;
  logic         [   BB_PKT_W-1:0] overrun_pkt;

  bb_output #(
      .CFG(BB_CFG_PRODUCT)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane0_valid      (lane0_valid),
      .lane0_rsp        (lane0_rsp),
      .lane1_valid      (lane1_valid),
      .lane1_rsp        (lane1_rsp),
      .time_base        (time_base),
      .m_axis_llr_tvalid(tvalid),
      .m_axis_llr_tready(tready),
      .m_axis_llr_tdata (tdata),
      .m_axis_llr_tuser (tuser),
      .m_axis_llr_tlast (tlast),
      .overrun_event    (overrun_event),
      .overrun_pkt      (overrun_pkt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // scenario state
  vec_t                   lane_at             [int];
  bit                     low_at              [int];
  int                     hold_markers_from;
  int                     hold_tail_size;
  int                     release_from;
  int                     release_until;
  int                     hold_markers_until;
  int                     cycle;
  longint unsigned        time_start;
  int                     deposit_at;
  bit                     deposit_marker;
  int unsigned            deposit_count;

  // model state
  beat_t                  buffer              [          $];
  vec_t                   pipe                [LANE_TO_OUT];
  bit                     affected;
  int unsigned            symbol_drops;
  bit              [ 7:0] symbol_first_pkt;
  bit              [11:0] symbol_first_symbol;
  bit                     expect_overrun;
  bit              [ 7:0] expect_overrun_pkt;

  // scenario results
  int                     sent;
  int                     delivered;
  int                     dropped;
  int                     marker_total;
  int                     markers;
  beat_t                  marker_log          [          $];
  int                     first_drop_cycle;

  // expected beats, built from the bit positions of the specification
  function automatic beat_t data_beat(input vec_t v);
    beat_t b;
    b = '{default: '0};
    b.data = v.llr;
    b.user[11:0] = v.subcarrier;
    b.user[23:12] = v.symbol;
    b.user[31:24] = v.pkt;
    b.user[36:33] = v.flags;
    b.user[103:40] = v.stamp;
    b.last = v.last;
    return b;
  endfunction

  function automatic void marker_layout(ref beat_t b);
    b.data = '0;
    b.data[31:0] = b.count;
    b.data[39:32] = b.first_pkt;
    b.data[51:40] = b.first_symbol;
    b.data[63:56] = b.last_pkt;
    b.data[79:68] = b.last_symbol;
    b.user = '0;
    b.user[23:12] = b.last_symbol;
    b.user[31:24] = b.last_pkt;
    b.user[32] = 1'b1;
    b.user[103:40] = b.stamp;
    b.last = 1'b1;
  endfunction

  function automatic bb_lane_rsp_t lane_word(input vec_t v);
    bb_lane_rsp_t rsp;
    rsp = '0;
    rsp.llr = v.llr;
    rsp.meta.flags.not_ready = v.flags[0];
    rsp.meta.flags.index_err = v.flags[1];
    rsp.meta.flags.apriori_err = v.flags[2];
    rsp.meta.flags.apriori_used = v.flags[3];
    // the output must clear these
    rsp.meta.flags.reserved = 3'($urandom);
    rsp.meta.last = v.last;
    rsp.meta.pkt_id = v.pkt;
    rsp.meta.symbol = v.symbol;
    rsp.meta.subcarrier = v.subcarrier;
    return rsp;
  endfunction

  function automatic vec_t random_vec(input bit [7:0] pkt, input bit [11:0] symbol,
                                      input bit [11:0] subcarrier, input bit last);
    vec_t v;
    v.valid = 1'b1;
    for (int word = 0; word < BB_LLR_BITS / 32; word++) begin
      v.llr[32*word+:32] = $urandom;
    end
    v.pkt = pkt;
    v.symbol = symbol;
    v.subcarrier = subcarrier;
    v.flags = 4'($urandom);
    v.last = last;
    v.stamp = '0;
    return v;
  endfunction

  // symbols of the given lengths, one vector per cycle from cycle start
  function automatic int add_symbols(input int start, input bit [7:0] pkt, input int lengths[$],
                                     input int gap = 0);
    int at = start;
    foreach (lengths[s]) begin
      for (int sc = 0; sc < lengths[s]; sc++) begin
        lane_at[at] = random_vec(pkt, 12'(s), 12'(sc), sc == lengths[s] - 1);
        at += 1 + gap;
      end
    end
    return at;
  endfunction

  task automatic reset_all();
    rst_n = 1'b0;
    lane0_valid = 1'b0;
    lane1_valid = 1'b0;
    lane0_rsp = '0;
    lane1_rsp = '0;
    tready = 1'b1;
    time_base = '0;
    lane_at.delete();
    low_at.delete();
    hold_markers_from = 0;
    hold_tail_size = 0;
    release_from = -1;
    release_until = -1;
    hold_markers_until = -1;
    deposit_at = -1;
    buffer.delete();
    foreach (pipe[i]) pipe[i] = '{default: '0};
    affected = 0;
    symbol_drops = 0;
    expect_overrun = 0;
    sent = 0;
    delivered = 0;
    dropped = 0;
    marker_total = 0;
    markers = 0;
    marker_log.delete();
    first_drop_cycle = -1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (tvalid !== 1'b0) fail("TVALID high in reset");
    rst_n = 1'b1;
    cycle = 0;
  endtask

  function automatic int unsigned saturated_sum(input int unsigned a, input int unsigned b);
    longint unsigned sum = longint'(a) + longint'(b);
    return (sum > COUNT_MAX) ? COUNT_MAX : int'(sum);
  endfunction

  // Drop counts near 2^32 need billions of dropped vectors, so the count
  // boundary test writes a count just below the maximum straight into the
  // output's registers and into the model. Force and release leave the value
  // in the register until the design next writes it.
  logic [MARKER_STATE_W-1:0] marker_state;

  task automatic deposit_counts();
    if ($bits(u_dut.marker) != MARKER_STATE_W) begin
      fail("marker state is not laid out as the deposit expects");
      return;
    end
    if (deposit_marker) begin
      if (buffer.size() == 0 || !buffer[$].marker) fail("deposit: the newest beat is not a marker");
      marker_state = u_dut.marker;
      marker_state[MARKER_STATE_W-1-:32] = deposit_count;
      force u_dut.marker = marker_state;
      release u_dut.marker;
      buffer[$].count = deposit_count;
      marker_layout(buffer[$]);
    end else begin
      if (!affected) fail("deposit: no symbol is being dropped");
      force u_dut.symbol_drops = deposit_count;
      release u_dut.symbol_drops;
      symbol_drops = deposit_count;
    end
  endtask

  function automatic bit beats_equal(input beat_t b);
    return tdata === b.data && tuser === b.user && tlast === b.last;
  endfunction

  // one cycle: drive at the falling edge, check and advance the model
  task automatic step();
    vec_t  arrival;
    vec_t  incoming;
    beat_t shown;
    bit    shown_valid;
    bit    accepted;
    int    held_before;

    if (cycle == deposit_at) deposit_counts();
    time_base = time_start + 64'(cycle);
    incoming  = '{default: '0};
    if (lane_at.exists(cycle)) incoming = lane_at[cycle];
    if (incoming.valid) begin
      incoming.stamp = time_start + 64'(cycle - int'(LANE_AFTER_INPUT));
      sent++;
    end
    lane0_valid = incoming.valid && (sent % 2 == 0);
    lane1_valid = incoming.valid && (sent % 2 == 1);
    lane0_rsp = lane0_valid ? lane_word(incoming) : bb_lane_rsp_t'($urandom);
    lane1_rsp = lane1_valid ? lane_word(incoming) : bb_lane_rsp_t'($urandom);

    arrival = pipe[LANE_TO_OUT-1];
    for (int i = LANE_TO_OUT - 1; i > 0; i--) pipe[i] = pipe[i-1];
    pipe[0] = incoming;

    // presented beat
    shown_valid = 1'b0;
    if (buffer.size() > 0) begin
      shown = buffer[0];
      shown_valid = 1'b1;
    end else if (arrival.valid && !affected) begin
      shown = data_beat(arrival);
      shown_valid = 1'b1;
    end

    if (low_at.exists(cycle)) tready = 1'b0;
    else if (cycle >= release_from && cycle < release_until) tready = 1'b1;
    else if (cycle >= hold_markers_from && cycle < hold_markers_until && shown_valid
             && (hold_tail_size == 0 ? shown.marker
                 : buffer.size() <= hold_tail_size && buffer[$].marker))
      tready = 1'b0;
    else tready = 1'b1;

    #1;
    if (tvalid !== shown_valid) begin
      fail($sformatf("cycle %0d: TVALID %b, expected %b", cycle, tvalid, shown_valid));
    end else if (shown_valid && !beats_equal(shown)) begin
      fail($sformatf(
           "cycle %0d: beat differs, TUSER %h expected %h, TDATA[79:0] %h expected %h",
           cycle,
           tuser,
           shown.user,
           tdata[79:0],
           shown.data[79:0]
           ));
    end
    if (overrun_event !== expect_overrun || (expect_overrun && overrun_pkt !== expect_overrun_pkt))
      fail($sformatf(
           "cycle %0d: overrun event %b pkt %h, expected %b pkt %h",
           cycle,
           overrun_event,
           overrun_pkt,
           expect_overrun,
           expect_overrun_pkt
           ));

    accepted = shown_valid && tready;
    if (accepted) begin
      if (shown.marker) begin
        markers++;
        marker_total += shown.count;
        marker_log.push_back(shown);
      end else begin
        delivered++;
      end
    end

    held_before = buffer.size();
    if (held_before > 0 && accepted) void'(buffer.pop_front());

    expect_overrun = 1'b0;
    if (arrival.valid) begin
      if (!affected && buffer.size() <= SLOTS - 2) begin
        if (!(held_before == 0 && accepted)) buffer.push_back(data_beat(arrival));
      end else begin
        dropped++;
        if (first_drop_cycle < 0) first_drop_cycle = cycle;
        expect_overrun = 1'b1;
        expect_overrun_pkt = arrival.pkt;
        if (!affected) begin
          affected = 1'b1;
          symbol_drops = 0;
          symbol_first_pkt = arrival.pkt;
          symbol_first_symbol = arrival.symbol;
        end
        if (symbol_drops != COUNT_MAX) symbol_drops++;
        if (arrival.last) begin
          if (held_before >= 2 && buffer[$].marker) begin
            buffer[$].count = saturated_sum(buffer[$].count, symbol_drops);
            buffer[$].last_pkt = arrival.pkt;
            buffer[$].last_symbol = arrival.symbol;
            buffer[$].stamp = arrival.stamp;
            marker_layout(buffer[$]);
          end else begin
            beat_t m;
            m = '{default: '0};
            m.marker = 1'b1;
            m.count = symbol_drops;
            m.first_pkt = symbol_first_pkt;
            m.first_symbol = symbol_first_symbol;
            m.last_pkt = arrival.pkt;
            m.last_symbol = arrival.symbol;
            m.stamp = arrival.stamp;
            marker_layout(m);
            if (buffer.size() >= SLOTS) fail("model: no free slot for a marker");
            buffer.push_back(m);
          end
          affected = 1'b0;
        end
      end
    end
    if (buffer.size() > SLOTS) fail("model: buffer over 65 slots");

    @(posedge clk);
    @(negedge clk);
    cycle++;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic finish_scenario(input string name);
    int last = hold_markers_until;
    int key;
    if (lane_at.last(key) && key > last) last = key;
    if (low_at.last(key) && key > last) last = key;
    run(last + 400);
    if (buffer.size() != 0 || affected) fail({name, ": model not drained"});
    // a deposited count stands for drops that never happened
    if (deposit_at >= 0) begin
      $display("%s: sent %0d delivered %0d markers %0d", name, sent, delivered, markers);
      return;
    end
    if (delivered + marker_total != sent)
      fail($sformatf(
           "%s: %0d delivered and %0d counted by markers, %0d sent",
           name,
           delivered,
           marker_total,
           sent
           ));
    if (marker_total != dropped)
      fail($sformatf("%s: markers count %0d, %0d dropped", name, marker_total, dropped));
    $display("%s: sent %0d delivered %0d dropped %0d markers %0d", name, sent, delivered, dropped,
             markers);
  endtask

  task automatic stall(input int first, input int length);
    for (int c = first; c < first + length; c++) low_at[c] = 1'b1;
  endtask

  // stall at full rate: every arrival meets TREADY low or an accepted head
  task automatic full_rate_stall(input int length);
    int lengths[$];
    int stall_start = 100;
    int first_lost;
    reset_all();
    time_start = 64'h0000_0007_FFFF_FF00;
    lengths = '{50, 50, 50, 50, 50, 50};
    void'(add_symbols(0, 8'h21, lengths));
    stall(stall_start, length);
    finish_scenario($sformatf("stall %0d", length));
    if (length <= 64) begin
      if (dropped != 0) fail($sformatf("stall %0d: %0d dropped", length, dropped));
    end else begin
      // the arrival in the 65th cycle of TREADY low is the first one lost
      first_lost = stall_start + 64 - int'(LANE_TO_OUT);
      if (first_drop_cycle != stall_start + 64)
        fail($sformatf("stall %0d: first drop in cycle %0d", length, first_drop_cycle));
      if (dropped != 50 - first_lost % 50 || markers != 1)
        fail($sformatf("stall %0d: %0d dropped in %0d markers", length, dropped, markers));
    end
  endtask

  task automatic three_short_symbols();
    int lengths[$];
    reset_all();
    time_start = 64'h1234_5678_0000_0010;
    // the first symbol fills the buffer, the next three are lost whole
    lengths = '{64, 6, 6, 6};
    void'(add_symbols(0, 8'h33, lengths));
    lengths = '{20};
    void'(add_symbols(120, 8'h34, lengths));
    stall(3, 82);
    finish_scenario("three short symbols");
    if (markers != 1 || marker_total != 18)
      fail($sformatf("three short symbols: %0d markers counting %0d", markers, marker_total));
    else if (marker_log[0].first_symbol != 1 || marker_log[0].last_symbol != 3)
      fail($sformatf(
           "three short symbols: marker spans symbols %0d to %0d",
           marker_log[0].first_symbol,
           marker_log[0].last_symbol
           ));
  endtask

  // The first symbol ends in a marker on a full buffer and the second is lost
  // while it drains. With tail_size 0 the marker is held as the presented
  // beat, so the second symbol needs its own marker; otherwise the drain
  // stops with the marker that far back and the second symbol extends it.
  task automatic marker_behind(input int tail_size);
    int lengths[$];
    string name;
    reset_all();
    name = $sformatf("marker behind %0d beats", tail_size);
    time_start = 64'h0000_0000_0000_0000;
    lengths = '{100, 300, 10};
    void'(add_symbols(0, 8'h44, lengths));
    stall(3, 120);
    hold_markers_until = 600;
    hold_tail_size = tail_size;
    finish_scenario(name);
    if (tail_size == 0) begin
      if (markers != 2 || marker_log[0].count != 36 || marker_log[1].count != 300)
        fail($sformatf("%s: %0d markers, the presented one was extended", name, markers));
    end else if (markers != 1 || marker_log[0].count != 336 || marker_log[0].last_symbol != 1) begin
      fail($sformatf("%s: %0d markers, expected one extended", name, markers));
    end
  endtask

  // As above, but the drain stops with the marker a few beats back and
  // resumes for a cycle or two around the arrival of the second symbol's end,
  // so the extension meets the marker while it is read out of the buffer.
  task automatic marker_read_race();
    int lengths [$];
    int closing;
    int early;
    for (int size = 2; size <= 5; size++) begin
      for (int offset = -3; offset <= 1; offset++) begin
        for (int width = 1; width <= 2; width++) begin
          reset_all();
          time_start = {$urandom, $urandom};
          lengths = '{100, 300, 10};
          void'(add_symbols(0, 8'h66, lengths));
          stall(3, 120);
          hold_markers_until = 600;
          hold_tail_size = size;
          closing = 399 + int'(LANE_TO_OUT);
          release_from = closing + offset;
          release_until = release_from + width;
          finish_scenario($sformatf("read race %0d %0d %0d", size, offset, width));
          // beats accepted before the closing arrival bring the marker forward
          early = (offset < 0) ? ((-offset < width) ? -offset : width) : 0;
          if ((size - early >= 2) != (markers == 1))
            fail($sformatf("read race: %0d markers", markers));
        end
      end
    end
  endtask

  task automatic long_symbol();
    int lengths[$];
    reset_all();
    time_start = 64'hFFFF_FFFF_FFFF_FF00;
    lengths = '{500, 40};
    void'(add_symbols(0, 8'h55, lengths));
    stall(150, 80);
    finish_scenario("long symbol");
    if (markers != 1 || dropped == 0) fail("long symbol: expected one marker");
    else if (marker_log[0].count != 500 - (first_drop_cycle - int'(LANE_TO_OUT)))
      fail("long symbol: marker count is not the rest of the symbol");
  endtask

  // The held-back marker of the first symbol is extended by the 300 vectors
  // of the second, after its count was set to start_count.
  task automatic count_limit_extended(input int unsigned start_count);
    int lengths[$];
    string name;
    reset_all();
    name = $sformatf("count limit, marker extended from %h", start_count);
    time_start = 64'h0000_0100_0000_0000;
    lengths = '{100, 300, 10};
    void'(add_symbols(0, 8'h77, lengths));
    stall(3, 120);
    hold_markers_until = 600;
    hold_tail_size = 3;
    deposit_at = 250;
    deposit_marker = 1'b1;
    deposit_count = start_count;
    finish_scenario(name);
    if (markers != 1 || marker_log[0].count != saturated_sum(start_count, 300))
      fail($sformatf("%s: %0d markers, count %h", name, markers, marker_log[0].count));
  endtask

  // The second symbol gets a marker of its own, and its drop count is set to
  // start_count while 153 of its vectors are still to be dropped.
  task automatic count_limit_new(input int unsigned start_count);
    int lengths[$];
    string name;
    reset_all();
    name = $sformatf("count limit, new marker from %h", start_count);
    time_start = 64'h0000_0200_0000_0000;
    lengths = '{100, 300, 10};
    void'(add_symbols(0, 8'h78, lengths));
    stall(3, 120);
    hold_markers_until = 600;
    hold_tail_size = 0;
    deposit_at = 250;
    deposit_marker = 1'b0;
    deposit_count = start_count;
    finish_scenario(name);
    if (markers != 2 || marker_log[1].count != saturated_sum(start_count, 153))
      fail($sformatf("%s: %0d markers, second count %h", name, markers, marker_log[1].count));
  endtask

  task automatic random_traffic(input int cycles);
    int at;
    int lengths[$];
    reset_all();
    time_start = {$urandom, $urandom};
    at = 0;
    while (at < cycles) begin
      lengths.delete();
      repeat (4) lengths.push_back(1 + $urandom_range(0, 40));
      at = add_symbols(at, 8'($urandom), lengths, $urandom_range(0, 1));
    end
    for (int c = 0; c < cycles; c++) begin
      if ($urandom_range(0, 99) < 15) low_at[c] = 1'b1;
      if ($urandom_range(0, 999) < 3) stall(c, $urandom_range(40, 120));
    end
    hold_markers_from = cycles / 4;
    hold_markers_until = cycles / 4 + 400;
    hold_tail_size = $urandom_range(0, 4);
    finish_scenario("random");
  endtask

  initial begin
    rst_n = 1'b0;
    full_rate_stall(64);
    full_rate_stall(65);
    three_short_symbols();
    for (int size = 0; size <= 5; size++) marker_behind(size == 1 ? 0 : size);
    long_symbol();
    marker_read_race();
    // 2^32 - 1 reached exactly, passed by one and passed by far
    count_limit_extended(COUNT_MAX - 300);
    count_limit_extended(COUNT_MAX - 299);
    count_limit_extended(COUNT_MAX - 10);
    count_limit_new(COUNT_MAX - 153);
    count_limit_new(COUNT_MAX - 152);
    count_limit_new(COUNT_MAX);
    random_traffic(6000);
    random_traffic(6000);
    if (errors == 0) $display("bb_output_tb: PASS");
    else $error("bb_output_tb: %0d errors", errors);
    $finish;
  end

  // AXI rule, checked apart from the model
  always @(posedge clk) begin
    if (rst_n && tvalid && !tready) begin
      automatic logic [BB_LLR_BITS-1:0] data_then = tdata;
      automatic bb_llr_user_t user_then = tuser;
      automatic logic last_then = tlast;
      @(negedge clk);
      if (!tvalid || tdata !== data_then || tuser !== user_then || tlast !== last_then)
        fail("beat changed held_before it was accepted");
    end
  end

endmodule
