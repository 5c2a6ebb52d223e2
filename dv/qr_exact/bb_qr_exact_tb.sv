// Sorted QR testbench, bit-exact against the reference model
module bb_qr_exact_tb;
  import bb_pkg::*;
  import bb_stim_pkg::*;

  `include "bb_model_dpi.svh"

  localparam bb_cfg_t CFG = BB_CFG_PRODUCT;
  localparam int DRAIN_CYCLES = 2 * BB_QR_MAX_LAT;
  localparam int REPORT_LIMIT = 20;
  localparam int STALL_LIMIT = 1000;

  // regularization, D in the working format and D2 at the norm's scale
  localparam longint D[8] = '{11585, 5181, 2528, 1257, 628, 314, 0, 0};
  localparam longint D2[8] = '{524289, 104855, 24964, 6167, 1538, 384, 0, 0};

  class qr_item;
    string        name;
    int           id;
    bb_qr_req_t   req;
    bb_chan_row_t row;
    bb_chan_row_t spec_row;
    longint       in_cycle;
  endclass

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       in_valid = 1'b0;
  logic       in_ready;
  bb_qr_req_t in_req = '0;
  logic       out_valid;
  bb_qr_rsp_t out_rsp;

  always #1 clk = ~clk;

  bb_qr #(
      .CFG(CFG)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_req   (in_req),
      .out_valid(out_valid),
      .out_rsp  (out_rsp)
  );

  int     errors = 0;
  int     model_errors = 0;
  int     matrices_sent = 0;
  int     rows_checked = 0;
  int     design_spec_diffs = 0;
  int     latency_first = -1;
  int     latency_min = 1 << 30;
  int     latency_max = -1;
  int     accepts = 0;
  int     close_accepts = 0;
  int     waiting = 0;
  int     longest_wait = 0;
  int     run_seed = 0;
  int     reps = 1;
  int     reset_cycles = 5;
  longint cycle = 0;
  longint last_accept = -10;
  longint first_accept = -1;

  qr_item sent_q                [$];
  qr_item flight_q              [$];

  function automatic void fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("[%0d] MISMATCH %s", cycle, message);
  endfunction

  function automatic void model_fail(qr_item item, string message);
    model_errors++;
    if (model_errors <= REPORT_LIMIT) $display("MODEL %s #%0d: %s", item.name, item.id, message);
  endfunction

  function automatic int s16(logic [15:0] value);
    return int'($signed(value));
  endfunction

  function automatic int s_r(logic [BB_R_W-1:0] value);
    return int'($signed(value));
  endfunction

  function automatic string row_difference(bb_chan_row_t seen, bb_chan_row_t want);
    string detail = "";
    if (seen.zero_diag !== want.zero_diag)
      detail = {detail, $sformatf(" zero_diag %b/%b", seen.zero_diag, want.zero_diag)};
    if (seen.mods !== want.mods) detail = {detail, $sformatf(" mods %h/%h", seen.mods, want.mods)};
    if (seen.perm !== want.perm) detail = {detail, $sformatf(" perm %h/%h", seen.perm, want.perm)};
    for (int k = 0; k < BB_STREAMS; k++) begin
      if (seen.r_diag[k] !== want.r_diag[k])
        detail = {
          detail, $sformatf(" r_diag[%0d] %0d/%0d", k, s_r(seen.r_diag[k]), s_r(want.r_diag[k]))
        };
      for (int i = 0; i < BB_ANTENNAS; i++) begin
        if (seen.qh[k][i] !== want.qh[k][i])
          detail = {
            detail,
            $sformatf(
                " qh[%0d][%0d] (%0d,%0d)/(%0d,%0d)",
                k,
                i,
                s16(
                    seen.qh[k][i][15:0]
                ),
                s16(
                    seen.qh[k][i][31:16]
                ),
                s16(
                    want.qh[k][i][15:0]
                ),
                s16(
                    want.qh[k][i][31:16]
                )
            )
          };
      end
    end
    for (int p = 0; p < BB_OFFDIAG; p++) begin
      if (seen.r_off[p] !== want.r_off[p])
        detail = {
          detail,
          $sformatf(
              " r_off[%0d] (%0d,%0d)/(%0d,%0d)",
              p,
              s_r(
                  seen.r_off[p][BB_R_W-1:0]
              ),
              s_r(
                  seen.r_off[p][2*BB_R_W-1:BB_R_W]
              ),
              s_r(
                  want.r_off[p][BB_R_W-1:0]
              ),
              s_r(
                  want.r_off[p][2*BB_R_W-1:BB_R_W]
              )
          )
        };
    end
    return detail;
  endfunction

  // Column order and flags recomputed from the Scaling and Column order
  // sections, to catch a model slip before it is blamed on the design.
  function automatic void check_order(qr_item item);
    longint norm[BB_STREAMS];
    longint key[BB_STREAMS];
    int n_streams = int'(item.req.n_streams);
    int order[BB_STREAMS];
    bb_chan_row_t spec_row;
    for (int j = 0; j < n_streams; j++) begin
      norm[j] = 0;
      for (int i = 0; i < BB_ANTENNAS; i++) begin
        for (int part = 0; part < 2; part++) begin
          longint a = scaled(item.req, j, i, part);
          norm[j] += a * a;
        end
      end
      key[j]   = norm[j] + (item.req.qr_mmse ? D2[item.req.mods[j]] : 0);
      order[j] = j;
    end
    for (int x = 1; x < n_streams; x++) begin
      for (int y = x; y > 0 && key[order[y]] < key[order[y-1]]; y--) begin
        int swap = order[y];
        order[y]   = order[y-1];
        order[y-1] = swap;
      end
    end
    spec_row = spec_qr(item.req, order, norm);
    item.spec_row = spec_row;
    if (spec_row !== item.row) begin
      bb_chan_row_t model_row = item.row;
      model_fail(item, {
                 "row differs from the specification's CORDIC QR (model/specification):",
                 row_difference(model_row, spec_row)
                 });
    end
    for (int k = 0; k < BB_STREAMS; k++) begin
      int want_perm = (k < n_streams) ? order[k] : k;
      if (int'(item.row.perm[k]) != want_perm)
        model_fail(item, $sformatf("perm[%0d] %0d, expected %0d", k, item.row.perm[k], want_perm));
      if (k < n_streams) begin
        if (item.row.mods[k] !== item.req.mods[want_perm])
          model_fail(item, $sformatf(
                     "mods[%0d] %0d, expected %0d", k, item.row.mods[k], item.req.mods[want_perm]));
        if ($signed(item.row.r_diag[k]) < 0) model_fail(item, $sformatf("r_diag[%0d] negative", k));
        if (item.row.zero_diag[k] != (item.row.r_diag[k] == 0))
          model_fail(item, $sformatf("zero_diag[%0d] disagrees with r_diag", k));
        if (item.req.qr_mmse && item.row.zero_diag[k] != (norm[want_perm] == 0))
          model_fail(item, $sformatf("zero_diag[%0d] in MMSE mode is not the zero norm", k));
      end else if (item.row.r_diag[k] != 0 || item.row.zero_diag[k] || item.row.qh[k] != 0) begin
        model_fail(item, $sformatf("sorted position %0d beyond N_s not zero", k));
      end
    end
  endfunction

  // Scaling section: gc has five more fraction bits at 4096-QAM, and the
  // rounding point moves with them and with the exponent of g
  function automatic longint scaled(bb_qr_req_t req, int j, int i, int part);
    int extra = (req.mods[j] == BB_QAM4096) ? 5 : 0;
    longint gc = (longint'(req.g) * longint'(bb_qam_norm(
        req.mods[j]
    )) + (longint'(1) << (15 - extra))) >>> (16 - extra);
    int shift = 15 + 8 + extra - BB_R_FRAC - int'(req.g_exp);
    longint h = longint'($signed(req.h[j][i][16*part+:16]));
    if (i >= int'(req.n_rx)) return 0;
    return sat((h * gc + (longint'(1) << (shift - 1))) >>> shift, BB_A_W);
  endfunction

  // CORDIC QR section worked independently of the model
  localparam int WIDE = BB_STREAMS + BB_ANTENNAS;
  localparam int ROWS = BB_ANTENNAS + BB_STREAMS;


  typedef longint w_t[ROWS][WIDE][2];  // row, column, part
  typedef bit steps_t[BB_CORDIC_ITER];

  localparam int GUARD = BB_CORDIC_GUARD;

  int range_faults = 0;

  function automatic longint corr(longint z);
    return (z * longint'(BB_CORDIC_KINV)) >>> 16;
  endfunction

  function automatic void note_range(longint value);
    longint limit = longint'(1) << (BB_CORDIC_W - 1);
    if (value >= limit || value < -limit) range_faults++;
  endfunction

  function automatic void vectoring(inout longint x, inout longint y, output int pre,
                                    output steps_t d);
    longint x_old;
    pre = 0;
    if (x < 0 && y >= 0) begin
      x_old = x;
      x = y;
      y = -x_old;
      pre = 1;
    end else if (x < 0 && y < 0) begin
      x_old = x;
      x = -y;
      y = x_old;
      pre = -1;
    end
    for (int i = 0; i < BB_CORDIC_ITER; i++) begin
      longint x_next;
      longint y_next;
      d[i] = (y >= 0);
      if (d[i]) begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
      end else begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
      end
      x = x_next;
      y = y_next;
      note_range(x);
      note_range(y);
    end
    x = corr(x);
    y = 0;
  endfunction

  function automatic void rotation(inout longint u, inout longint v, input int pre,
                                   input steps_t d);
    longint u_old;
    if (pre == 1) begin
      u_old = u;
      u = v;
      v = -u_old;
    end else if (pre == -1) begin
      u_old = u;
      u = -v;
      v = u_old;
    end
    for (int i = 0; i < BB_CORDIC_ITER; i++) begin
      longint u_next;
      longint v_next;
      if (d[i]) begin
        u_next = u + (v >>> i);
        v_next = v - (u >>> i);
      end else begin
        u_next = u - (v >>> i);
        v_next = v + (u >>> i);
      end
      u = u_next;
      v = v_next;
      note_range(u);
      note_range(v);
    end
    u = corr(u);
    v = corr(v);
  endfunction

  function automatic longint round_guard(longint value, int bits);
    return (value + (longint'(1) << (bits - 1))) >>> bits;
  endfunction

  function automatic longint sat(longint value, int bits);
    longint high = (longint'(1) << (bits - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  function automatic longint sat16(longint value);
    return sat(value, 16);
  endfunction

  function automatic void givens(ref w_t w, input int p, input int q, input int k);
    int pre;
    steps_t d;
    longint x = w[p][k][0];
    longint y = w[q][k][0];
    vectoring(x, y, pre, d);
    w[p][k][0] = x;
    w[p][k][1] = 0;
    w[q][k][0] = 0;
    w[q][k][1] = 0;
    for (int j = k + 1; j < WIDE; j++) begin
      for (int part = 0; part < 2; part++) begin
        longint u = w[p][j][part];
        longint v = w[q][j][part];
        rotation(u, v, pre, d);
        w[p][j][part] = u;
        w[q][j][part] = v;
      end
    end
  endfunction

  function automatic void phase(ref w_t w, input int i, input int k);
    int pre;
    steps_t d;
    longint x = w[i][k][0];
    longint y = w[i][k][1];
    vectoring(x, y, pre, d);
    w[i][k][0] = x;
    w[i][k][1] = 0;
    for (int j = k + 1; j < WIDE; j++) begin
      longint u = w[i][j][0];
      longint v = w[i][j][1];
      rotation(u, v, pre, d);
      w[i][j][0] = u;
      w[i][j][1] = v;
    end
  endfunction

  // The schedule by its rule: row i works on columns 0 to min(i, 3). Each
  // step pairs, per column, the rows that took their phase there in an
  // earlier step in ascending order, then gives every other row that has not
  // taken its phase at its column that phase. Operations of absent rows, and
  // pairs whose second row is absent, are left out. Returns the step count.
  function automatic int run_schedule(ref w_t w, input int present);
    int col[ROWS];
    bit phased[ROWS];
    bit done[ROWS];
    int steps = 0;
    for (int i = 0; i < ROWS; i++) begin
      col[i]    = 0;
      phased[i] = 1'b0;
      done[i]   = 1'b0;
    end
    forever begin
      bit busy[ROWS];
      int listed[$];
      int phases[$];
      int any = 0;
      for (int i = 0; i < ROWS; i++) busy[i] = 1'b0;
      for (int k = 0; k < BB_STREAMS; k++) begin
        listed.delete();
        for (int i = 0; i < ROWS; i++) begin
          if (!done[i] && col[i] == k && phased[i]) listed.push_back(i);
        end
        for (int x = 0; x + 1 < listed.size(); x += 2) begin
          int p = listed[x];
          int q = listed[x+1];
          if (q < present) givens(w, p, q, k);
          busy[p] = 1'b1;
          busy[q] = 1'b1;
          any++;
          if (k < ((q < BB_STREAMS - 1) ? q : BB_STREAMS - 1)) begin
            col[q]    = k + 1;
            phased[q] = 1'b0;
          end else begin
            done[q] = 1'b1;
          end
        end
      end
      for (int i = 0; i < ROWS; i++) begin
        if (!done[i] && !phased[i] && !busy[i]) phases.push_back(i);
      end
      foreach (phases[x]) begin
        if (phases[x] < present) phase(w, phases[x], col[phases[x]]);
        phased[phases[x]] = 1'b1;
        any++;
      end
      if (any == 0) return steps;
      steps++;
    end
  endfunction

  int schedule_steps = -1;

  function automatic bb_chan_row_t spec_qr(bb_qr_req_t req, int order[BB_STREAMS],
                                           longint norm[BB_STREAMS]);
    w_t w;
    bb_chan_row_t row = '0;
    int n_streams = int'(req.n_streams);
    int n_rx = int'(req.n_rx);
    int present = n_rx + (req.qr_mmse ? n_streams : 0);
    int pair = 0;
    for (int i = 0; i < ROWS; i++) begin
      for (int c = 0; c < WIDE; c++) begin
        for (int part = 0; part < 2; part++) w[i][c][part] = 0;
      end
    end
    for (int i = 0; i < n_rx; i++) begin
      for (int k = 0; k < n_streams; k++) begin
        for (int part = 0; part < 2; part++) begin
          w[i][k][part] = scaled(req, order[k], i, part) <<< GUARD;
        end
      end
      w[i][BB_STREAMS+i][0] = longint'(1) << (16 + GUARD);
    end
    if (req.qr_mmse) begin
      for (int k = 0; k < n_streams; k++) w[n_rx+k][k][0] = D[req.mods[order[k]]];
    end
    schedule_steps = run_schedule(w, present);
    for (int k = 0; k < BB_STREAMS; k++) begin
      row.perm[k] = 2'((k < n_streams) ? order[k] : k);
      if (k >= n_streams) continue;
      row.mods[k] = req.mods[order[k]];
      row.r_diag[k] = BB_R_W'(sat(round_guard(w[k][k][0], GUARD), BB_R_W));
      if (req.qr_mmse && norm[order[k]] == 0) row.r_diag[k] = '0;
      row.zero_diag[k] = (row.r_diag[k] == 0);
      for (int i = 0; i < BB_ANTENNAS; i++) begin
        row.qh[k][i] = {
          16'(sat16(round_guard(w[k][BB_STREAMS+i][1], GUARD + 2))),
          16'(sat16(round_guard(w[k][BB_STREAMS+i][0], GUARD + 2)))
        };
      end
    end
    for (int j = 0; j < BB_STREAMS; j++) begin
      for (int k = j + 1; k < BB_STREAMS; k++) begin
        if (k < n_streams)
          row.r_off[pair] = {
            BB_R_W'(sat(round_guard(w[j][k][1], GUARD), BB_R_W)),
            BB_R_W'(sat(round_guard(w[j][k][0], GUARD), BB_R_W))
          };
        pair++;
      end
    end
    return row;
  endfunction

  function automatic qr_item predict(string name, bb_qr_req_t req);
    qr_item item = new();
    bit [$bits(bb_qr_req_t)-1:0] req_bits = req;
    bit [$bits(bb_chan_row_t)-1:0] row_bits;
    item.name = name;
    item.id   = matrices_sent;
    item.req  = req;
    bb_model_qr(req_bits, row_bits);
    item.row = row_bits;
    check_order(item);
    return item;
  endfunction

  // Driver, in_valid held until in_ready. It drives on the falling edge and
  // learns of the transfer from the monitor, so that no simulator has to
  // order it against the design's flops at the rising edge.
  bit accepted = 1'b0;

  task automatic send(string name, bb_qr_req_t req, int gap = 0);
    qr_item item = predict(name, req);
    repeat (gap) @(negedge clk);
    in_valid = 1'b1;
    in_req   = req;
    sent_q.push_back(item);
    matrices_sent++;
    begin
      int waited = 0;
      do begin
        @(negedge clk);
        waited++;
        if (waited > STALL_LIMIT) begin
          $display("FAIL bb_qr_exact_tb: in_ready low for %0d cycles", STALL_LIMIT);
          $fatal(1, "bb_qr_exact_tb stalled");
        end
      end while (!accepted);
    end
    in_valid = 1'b0;
    in_req   = '0;
  endtask

  // monitor
  always @(posedge clk) begin
    cycle++;
    accepted = rst_n && in_valid && in_ready;
    // a matrix every second cycle, so a waiting matrix waits one cycle at most
    if (rst_n && in_valid && !in_ready) begin
      waiting++;
      if (waiting > longest_wait) longest_wait = waiting;
    end else begin
      waiting = 0;
    end
    if (rst_n) begin
      if (in_valid && in_ready) accept();
      if (out_valid) check_output();
    end
  end

  function automatic void accept();
    qr_item item;
    if (sent_q.size() == 0) begin
      fail("accepted a matrix that was not sent");
      return;
    end
    item = sent_q.pop_front();
    item.in_cycle = cycle;
    if (cycle - last_accept < 2) close_accepts++;
    if (first_accept < 0) first_accept = cycle;
    last_accept = cycle;
    accepts++;
    flight_q.push_back(item);
  endfunction

  function automatic void check_output();
    qr_item item;
    int latency;
    if (flight_q.size() == 0) begin
      fail("out_valid with no matrix in flight");
      return;
    end
    item = flight_q.pop_front();
    latency = int'(cycle - item.in_cycle);
    if (latency_first < 0) latency_first = latency;
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    if (out_rsp.bank !== item.req.bank || out_rsp.addr !== item.req.addr)
      fail($sformatf(
           "%s #%0d bank %0d addr %0d, sent bank %0d addr %0d",
           item.name,
           item.id,
           out_rsp.bank,
           out_rsp.addr,
           item.req.bank,
           item.req.addr
           ));
    if (out_rsp.row !== item.spec_row) design_spec_diffs++;
    if (out_rsp.row !== item.row)
      fail($sformatf(
           "%s #%0d row differs (design/model):%s",
           item.name,
           item.id,
           row_difference(
               out_rsp.row, item.row
           )
           ));
    rows_checked++;
  endfunction



  // stimulus
  function automatic bb_qr_req_t random_matrix(bb_rng rng, int n_streams, bit garbage);
    bb_channel channel = new();
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods = '0;
    bb_qr_req_t req;
    logic bank;
    logic [BB_SC_W-1:0] addr;
    for (int j = 0; j < n_streams; j++) mods[j] = BB_MOD_W'(rng.below(int'(BB_MOD_MAX) + 1));
    channel.randomize_channel(rng, n_streams, mods, real'(rng.range(0, 40)));
    // one draw per statement, so every simulator draws in the same order
    bank = rng.chance(50);
    addr = BB_SC_W'(rng.below(4096));
    req  = channel.qr_req(bank, addr);
    // g spread over its whole range, including the saturating end
    case (rng.below(
        4
    ))
      0: req.g = BB_G_W'(rng.range(1, 255));
      1: req.g = BB_G_W'(rng.range(256, 4095));
      2: req.g = BB_G_W'(rng.range(4096, 65535));
      default: ;
    endcase
    req.g_exp = BB_G_EXP_W'(rng.below(1 << BB_G_EXP_W));
    // four or eight antennas, the absent ones zero as the source sends them
    req.n_rx = rng.chance(50) ? BB_NRX_8 : BB_NRX_4;
    req.qr_mmse = rng.chance(50);
    for (int j = 0; j < BB_STREAMS; j++)
    for (int i = int'(req.n_rx); i < BB_ANTENNAS; i++) req.h[j][i] = '0;
    if (garbage) begin
      for (int j = n_streams; j < BB_STREAMS; j++)
      for (int i = 0; i < BB_ANTENNAS; i++) req.h[j][i] = 32'(rng.next());
    end
    return req;
  endfunction

  task automatic random_shapes(string name, int count, int gap_percent);
    bb_rng rng = new(bb_seed(name, run_seed));
    for (int v = 0; v < count; v++) begin
      int n_streams = (v % 4) + 1;
      bit garbage = rng.chance(25);
      bb_qr_req_t req = random_matrix(rng, n_streams, garbage);
      int gap = rng.chance(gap_percent) ? rng.range(1, 5) : 0;
      send($sformatf("%s_s%0d", name, n_streams), req, gap);
    end
  endtask

  // hand-sized matrices whose rows are easy to follow by hand
  task automatic simple_matrices();
    bb_qr_req_t req = '0;
    req.n_rx = BB_NRX_4;
    req.g = 16'd256;
    req.n_streams = 3'd1;
    req.h[0][0] = {16'sd0, 16'sd16384};
    send("simple_real_1x1", req);
    req.h[0][0] = {16'sd16384, 16'sd0};
    send("simple_imag_1x1", req);
    req.h[0][0] = {16'sd0, -16'sd16384};
    send("simple_negative_1x1", req);
    req.h[0][0] = '0;
    req.h[0][1] = {16'sd0, 16'sd16384};
    send("simple_second_antenna_1x1", req);
    req = '0;
    req.n_rx = BB_NRX_8;
    req.g = 16'd256;
    req.n_streams = 3'd2;
    req.mods = {3'd0, 3'd0, 3'd1, 3'd1};
    req.h[0][0] = {16'sd0, 16'sd8192};
    req.h[1][1] = {16'sd0, 16'sd16384};
    send("simple_diagonal_8x2", req);
    req.h[1][1] = '0;
    req.h[1][7] = {16'sd0, 16'sd16384};
    send("simple_last_antenna_8x2", req);
  endtask

  task automatic zero_columns();
    bb_rng rng = new(bb_seed("qr_zero_column", run_seed));
    // 8x4 with the zero column at each position first
    for (int v = 0; v < 20; v++) begin
      int n_streams = (v < 4) ? 4 : (v % 4) + 1;
      bb_qr_req_t req = random_matrix(rng, n_streams, 1'b0);
      int column = rng.below(n_streams);
      if (v < 4) begin
        req.n_rx = BB_NRX_8;
        column   = v;
      end
      req.h[column] = '0;
      if (v >= 16) req.h = '0;
      send($sformatf("zero_column_s%0d", n_streams), req);
    end
  endtask

  task automatic rank_deficient();
    bb_rng rng = new(bb_seed("qr_rank_deficient", run_seed));
    for (int v = 0; v < 16; v++) begin
      int n_streams = (v % 3) + 2;
      bb_qr_req_t req = random_matrix(rng, n_streams, 1'b0);
      int source = rng.below(n_streams);
      int target = (source + 1 + rng.below(n_streams - 1)) % n_streams;
      // copy, negated copy, or multiple by j, so the column span drops
      for (int i = 0; i < BB_ANTENNAS; i++) begin
        logic signed [15:0] re = req.h[source][i][15:0];
        logic signed [15:0] im = req.h[source][i][31:16];
        case (v % 3)
          0: req.h[target][i] = {im, re};
          1: req.h[target][i] = {-im, -re};
          default: req.h[target][i] = {re, -im};
        endcase
      end
      if (v % 4 == 3) req.mods[target] = req.mods[source];
      if (v >= 13) for (int j = 1; j < n_streams; j++) req.h[j] = req.h[0];
      send($sformatf("rank_deficient_s%0d", n_streams), req);
    end
  endtask

  task automatic full_scale();
    bb_rng rng = new(bb_seed("qr_full_scale", run_seed));
    for (int v = 0; v < 20; v++) begin
      int n_streams = (v % 4) + 1;
      bb_qr_req_t req = random_matrix(rng, n_streams, 1'b0);
      for (int j = 0; j < n_streams; j++) begin
        for (int i = 0; i < BB_ANTENNAS; i++) begin
          logic [15:0] re = rng.chance(50) ? 16'sh7FFF : 16'sh8000;
          logic [15:0] im = rng.chance(50) ? 16'sh7FFF : 16'sh8000;
          req.h[j][i] = {im, re};
        end
      end
      req.g = (v < 10) ? 16'hFFFF : BB_G_W'(rng.range(1, 65535));
      req.g_exp = (v < 10) ? '1 : BB_G_EXP_W'(rng.below(1 << BB_G_EXP_W));
      if (v % 5 == 0) req.mods = '0;
      if (v % 5 == 1) req.mods = {BB_STREAMS{BB_MOD_W'(BB_QAM4096)}};
      for (int j = 0; j < BB_STREAMS; j++)
      for (int i = int'(req.n_rx); i < BB_ANTENNAS; i++) req.h[j][i] = '0;
      send($sformatf("full_scale_s%0d", n_streams), req);
    end
    // 8x2 QPSK at the largest g, column 1 at -32768 in every part
    for (int v = 0; v < 4; v++) begin
      bb_qr_req_t req = random_matrix(rng, 2, 1'b0);
      req.n_rx = BB_NRX_8;
      req.mods = '0;
      req.g = 16'hFFFF;
      req.g_exp = '1;
      for (int i = 0; i < BB_ANTENNAS; i++) begin
        req.h[0][i] = {16'(rng.next()), 16'(rng.next())};
        req.h[1][i] = {16'sh8000, 16'sh8000};
      end
      send("saturated_column_8x2", req);
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", run_seed));
    void'($value$plusargs("reps=%d", reps));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    // Release reset just after a rising edge, as the reset synchronizer does
    repeat (reset_cycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(negedge clk);

    simple_matrices();
    random_shapes("qr_back_to_back", 200 * reps, 0);
    random_shapes("qr_gaps", 100 * reps, 40);
    zero_columns();
    rank_deficient();
    full_scale();

    repeat (DRAIN_CYCLES) @(negedge clk);
    report();
  end

  task automatic report();
    $display("qr: %0d matrices sent, %0d rows compared", matrices_sent, rows_checked);
    $display("qr: latency %0d cycles (min %0d, max %0d, specification limit %0d)", latency_first,
             latency_min, latency_max, BB_QR_MAX_LAT);
    $display("qr: %0d accepts in %0d cycles, %0d closer than two cycles", accepts,
             last_accept - first_accept + 1, close_accepts);
    if (latency_min != latency_max) fail("latency varies");
    if (latency_max > int'(BB_QR_MAX_LAT)) fail("latency above the specification's limit");
    $display("qr: longest wait of an offered matrix %0d cycles", longest_wait);
    if (close_accepts != 0) fail("accepted two matrices in consecutive cycles");
    if (longest_wait > 1) fail("a matrix waited longer than one cycle");
    if (rows_checked != matrices_sent) fail("not every matrix produced a row");
    if (sent_q.size() + flight_q.size() != 0) fail("matrices left in flight");
    if (rows_checked == 0) fail("nothing was checked");
    $display("qr: %0d rows of the design differ from the recomputation", design_spec_diffs);
    $display("qr: %0d CORDIC values outside %0d bits in the recomputation", range_faults,
             BB_CORDIC_W);
    if (range_faults != 0) fail("a CORDIC value left the specification's word range");
    $display("qr: %0d steps in the recomputed schedule", schedule_steps);
    if (schedule_steps != 14) fail("the schedule rule does not give 14 steps");
    $display("qr: %0d design mismatches, %0d model inconsistencies", errors, model_errors);
    if (errors + model_errors == 0) begin
      $display("PASS bb_qr_exact_tb");
      $finish;
    end else begin
      $display("FAIL bb_qr_exact_tb");
      $fatal(1, "bb_qr_exact_tb failed");
    end
  endtask

endmodule
