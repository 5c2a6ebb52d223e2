// Unit testbench of the sorted QR, driven by vectors from qr_ref.py
module bb_qr_tb;

  import bb_pkg::*;
  import bb_qr_pkg::*;

  // float-check tolerances, identical to qr_ref.py
  localparam real R_ABS = 4.0;
  localparam real R_COND = 4.0;
  localparam real R_REL = 1.0e-4;
  localparam real QH_ABS = 4.0;
  localparam real QH_COND = 8.0;
  localparam real PIVOT_MIN = 16.0;
  localparam real UNITARY_TOL = 5.0e-4;
  localparam real RECON_ABS = 6.0;
  localparam real RECON_REL = 1.0e-4;
  localparam real MMSE_COND_MAX = 256.0;

  // MMSE regularization in the working format, 14 fraction bits
  localparam int D[6] = '{11585, 5181, 2528, 1257, 628, 314};

  localparam int MAX_GAP = 4;
  // reset phase: matrices offered back to back, reset after RESET_AT of them
  localparam int RESET_BURST = 100;
  localparam int RESET_AT = 70;
  localparam int RESET_CYCLES = 3;
  localparam int TIMEOUT = 200_000;

  localparam int RX = BB_ANTENNAS;
  localparam int OFF_J[6] = '{0, 0, 0, 1, 1, 2};
  localparam int OFF_K[6] = '{1, 2, 3, 2, 3, 3};

  typedef struct {
    int case_id;
    int mode;  // 0: offered every cycle, 1: random gaps
    int n_streams;
    int g;
    int g_exp;
    int bank;
    int addr;
    int n_rx;
    int mmse;
    int mods[4];
    int h[4][RX][2];  // [column][antenna][re, im]
    // exact row
    int r_diag[4];
    int r_off[6][2];
    int qh[4][RX][2];
    int perm[4];
    int mods_sorted[4];
    int zero_diag[4];
    // float reference: sorted a and R in units of 2^-BB_R_FRAC, Q^H in 2^-14
    real a[RX][4][2];
    real r[4][4][2];
    real q[4][RX][2];
  } vector_t;

  // checks, each counted per case
  typedef enum int {
    CHK_EXACT,
    CHK_ORDER,
    CHK_FLOAT_R,
    CHK_FLOAT_QH,
    CHK_UNITARY,
    CHK_RECON,
    CHK_DIAG,
    CHK_ABSENT,
    CHK_ABSENT_RX,
    CHK_TAG,
    CHK_COUNT
  } check_e;

  string check_name[CHK_COUNT] = '{
      "exact row",
      "column order",
      "R vs float QR",
      "Q^H vs float QR",
      "Q^H Q = I (float Q^H Q in MMSE mode)",
      "Q^H A = R (float Q^H A in MMSE mode)",
      "diagonal real and nonnegative",
      "zero beyond n_streams",
      "Q^H zero on absent antennas",
      "bank, address and order"
  };

  vector_t vectors[$];
  string case_names[$];
  int failures[][CHK_COUNT];
  int matrices[];
  int float_skipped[];

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  bb_qr_req_t in_req;
  logic out_valid;
  bb_qr_rsp_t out_rsp;

  bb_qr dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_req   (in_req),
      .out_valid(out_valid),
      .out_rsp  (out_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // vector files

  function automatic void read_vectors(string path, string case_path);
    int    fd;
    int    count;
    int    code;
    string name;
    fd = $fopen(case_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s, run dv/qr/qr_ref.py first", case_path);
    code = $fscanf(fd, "%d", count);
    for (int c = 0; c < count; c++) begin
      code = $fscanf(fd, "%s", name);
      case_names.push_back(name);
    end
    $fclose(fd);

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s, run dv/qr/qr_ref.py first", path);
    code = $fscanf(fd, "%d", count);
    for (int m = 0; m < count; m++) begin
      vector_t v;
      code = 0;
      code += $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d",
          v.case_id,
          v.mode,
          v.n_streams,
          v.g,
          v.g_exp,
          v.bank,
          v.addr,
          v.n_rx,
          v.mmse
      );
      for (int j = 0; j < 4; j++) code += $fscanf(fd, "%d", v.mods[j]);
      for (int j = 0; j < 4; j++)
      for (int i = 0; i < RX; i++)
      for (int p = 0; p < 2; p++) code += $fscanf(fd, "%d", v.h[j][i][p]);
      for (int k = 0; k < 4; k++) code += $fscanf(fd, "%d", v.r_diag[k]);
      for (int x = 0; x < 6; x++)
      for (int p = 0; p < 2; p++) code += $fscanf(fd, "%d", v.r_off[x][p]);
      for (int k = 0; k < 4; k++)
      for (int i = 0; i < RX; i++)
      for (int p = 0; p < 2; p++) code += $fscanf(fd, "%d", v.qh[k][i][p]);
      for (int k = 0; k < 4; k++) code += $fscanf(fd, "%d", v.perm[k]);
      for (int k = 0; k < 4; k++) code += $fscanf(fd, "%d", v.mods_sorted[k]);
      for (int k = 0; k < 4; k++) code += $fscanf(fd, "%d", v.zero_diag[k]);
      for (int i = 0; i < RX; i++)
      for (int k = 0; k < 4; k++)
      for (int p = 0; p < 2; p++) code += $fscanf(fd, "%f", v.a[i][k][p]);
      for (int k = 0; k < 4; k++)
      for (int j = 0; j < 4; j++)
      for (int p = 0; p < 2; p++) code += $fscanf(fd, "%f", v.r[k][j][p]);
      for (int k = 0; k < 4; k++)
      for (int i = 0; i < RX; i++)
      for (int p = 0; p < 2; p++) code += $fscanf(fd, "%f", v.q[k][i][p]);
      if (code != 9 + 4 + 8 * RX + 4 + 12 + 8 * RX + 12 + 8 * RX + 32 + 8 * RX) begin
        $fatal(1, "%s: matrix %0d is short (%0d fields)", path, m, code);
      end
      vectors.push_back(v);
    end
    $fclose(fd);
  endfunction

  function automatic bb_qr_req_t to_request(vector_t v);
    bb_qr_req_t req;
    req.qr_mmse   = v.mmse[0];
    req.n_streams = 3'(v.n_streams);
    req.n_rx      = BB_NRX_W'(v.n_rx);
    req.g         = 16'(v.g);
    req.g_exp     = BB_G_EXP_W'(v.g_exp);
    req.bank      = v.bank[0];
    req.addr      = BB_SC_W'(v.addr);
    for (int j = 0; j < 4; j++) begin
      req.mods[j] = 3'(v.mods[j]);
      for (int i = 0; i < RX; i++) begin
        req.h[j][i] = {16'(v.h[j][i][1]), 16'(v.h[j][i][0])};
      end
    end
    return req;
  endfunction

  // what the source shows while it offers nothing
  function automatic bb_qr_req_t noise();
    logic [$bits(bb_qr_req_t)-1:0] bits;
    bits = '0;
    for (int b = 0; b < $bits(bb_qr_req_t); b += 32) begin
      bits = (bits << 32) | $bits(bits)'($urandom());
    end
    return bb_qr_req_t'(bits);
  endfunction

  // small complex helpers on (re, im) reals

  function automatic real clip_r(real x);
    real high;
    high = real'((longint'(1) << (BB_R_W - 1)) - 1);
    if (x > high) return high;
    if (x < -high - 1.0) return -high - 1.0;
    return x;
  endfunction

  function automatic real magnitude(real re, real im);
    return $sqrt(re * re + im * im);
  endfunction

  function automatic int field(logic [31:0] word, int part);
    return part == 0 ? int'($signed(word[15:0])) : int'($signed(word[31:16]));
  endfunction

  // one part of an off-diagonal R entry
  function automatic int r_field(logic [2*BB_R_W-1:0] word, int part);
    logic signed [BB_R_W-1:0] value;
    value = word[part*BB_R_W+:BB_R_W];
    return int'(value);
  endfunction

  // R entry (k, j) of the output row, j >= k
  function automatic void row_r(bb_chan_row_t row, int k, int j, output real re, output real im);
    re = 0.0;
    im = 0.0;
    if (k == j) begin
      re = real'($signed(row.r_diag[k]));
    end else begin
      for (int x = 0; x < 6; x++) begin
        if (OFF_J[x] == k && OFF_K[x] == j) begin
          re = real'(r_field(row.r_off[x], 0));
          im = real'(r_field(row.r_off[x], 1));
        end
      end
    end
  endfunction

  function automatic void fail(int idx, check_e check, string text);
    vector_t v;
    v = vectors[idx];
    if (failures[v.case_id][check] < 3) begin
      $display("  mismatch %s matrix %0d (%0dx%0d%s): %s: %s", case_names[v.case_id], idx, v.n_rx,
               v.n_streams, v.mmse != 0 ? " MMSE" : "", check_name[check], text);
    end
    failures[v.case_id][check]++;
  endfunction

  // every check of one output row
  function automatic void check_row(int idx, bb_qr_rsp_t rsp);
    vector_t      v;
    bb_chan_row_t row;
    int           n;
    real          amax;
    real          rho;
    real          pivot_min;
    real          gram_tol;
    real          recon_tol;
    int           compared;
    int           rows;
    v   = vectors[idx];
    row = rsp.row;
    n   = v.n_streams > 4 ? 4 : v.n_streams;

    // bank and address, which also fix the order
    if (rsp.bank !== v.bank[0] || rsp.addr !== BB_SC_W'(v.addr)) begin
      fail(idx, CHK_TAG, $sformatf(
           "bank %0d addr %0d, expected %0d %0d", rsp.bank, rsp.addr, v.bank, v.addr));
    end

    // exact against the specification's arithmetic
    for (int k = 0; k < 4; k++) begin
      if ($signed(row.r_diag[k]) != v.r_diag[k]) begin
        fail(idx, CHK_EXACT, $sformatf(
             "r_diag[%0d] %0d, expected %0d", k, $signed(row.r_diag[k]), v.r_diag[k]));
      end
      if (row.zero_diag[k] != v.zero_diag[k][0] || row.mods[k] != 3'(v.mods_sorted[k])) begin
        fail(idx, CHK_EXACT, $sformatf("zero_diag/mods[%0d]", k));
      end
      for (int i = 0; i < RX; i++) begin
        for (int p = 0; p < 2; p++) begin
          if (field(row.qh[k][i], p) != v.qh[k][i][p]) begin
            fail(idx, CHK_EXACT, $sformatf(
                 "qh[%0d][%0d] part %0d %0d, expected %0d",
                 k,
                 i,
                 p,
                 field(
                     row.qh[k][i], p
                 ),
                 v.qh[k][i][p]
                 ));
          end
        end
      end
    end
    for (int x = 0; x < 6; x++) begin
      for (int p = 0; p < 2; p++) begin
        if (r_field(row.r_off[x], p) != v.r_off[x][p]) begin
          fail(
              idx, CHK_EXACT, $sformatf(
              "r_off[%0d] part %0d %0d, expected %0d", x, p, r_field(row.r_off[x], p), v.r_off[x][p]
              ));
        end
      end
    end

    // column order
    for (int k = 0; k < 4; k++) begin
      if (int'(row.perm[k]) != v.perm[k]) begin
        fail(idx, CHK_ORDER, $sformatf("perm[%0d] %0d, expected %0d", k, row.perm[k], v.perm[k]));
      end
    end

    // diagonal
    for (int k = 0; k < 4; k++) begin
      if (row.r_diag[k][BB_R_W-1]) begin
        fail(idx, CHK_DIAG, $sformatf("r_diag[%0d] negative", k));
      end
    end

    // entries beyond n_streams
    for (int k = n; k < 4; k++) begin
      if (row.r_diag[k] != 0 || row.zero_diag[k] || row.mods[k] != 0
          || int'(row.perm[k]) != k) begin
        fail(idx, CHK_ABSENT, $sformatf("position %0d not cleared", k));
      end
      for (int i = 0; i < RX; i++) begin
        if (row.qh[k][i] != 0) fail(idx, CHK_ABSENT, $sformatf("qh[%0d][%0d] not zero", k, i));
      end
    end

    // absent antennas
    for (int k = 0; k < 4; k++) begin
      for (int i = v.n_rx; i < RX; i++) begin
        if (row.qh[k][i] != 0) begin
          fail(idx, CHK_ABSENT_RX, $sformatf("qh[%0d][%0d] not zero", k, i));
        end
      end
    end
    for (int x = 0; x < 6; x++) begin
      if (OFF_K[x] >= n && row.r_off[x] != 0) begin
        fail(idx, CHK_ABSENT, $sformatf("r_off[%0d] not zero", x));
      end
    end

    // R and Q^H against the float QR, row by row while the pivots allow
    // In MMSE mode the column norms include d, and a zero stream's diagonal
    // is zero by rule.
    amax = 1.0;
    for (int k = 0; k < n; k++) begin
      real norm2;
      norm2 = 0.0;
      for (int i = 0; i < RX; i++) norm2 += v.a[i][k][0] ** 2 + v.a[i][k][1] ** 2;
      if (v.mmse != 0) norm2 += (real'(D[v.mods_sorted[k]]) / 16.0) ** 2;
      if ($sqrt(norm2) > amax) amax = $sqrt(norm2);
    end
    pivot_min = PIVOT_MIN;
    if (v.mmse != 0 && amax / MMSE_COND_MAX > pivot_min) pivot_min = amax / MMSE_COND_MAX;
    rho = 1.0e30;
    compared = 0;
    for (int k = 0; k < n; k++) begin
      real tol_r;
      real tol_q;
      if (v.r[k][k][0] > 0.0 && v.r[k][k][0] < rho) rho = v.r[k][k][0];
      if (rho < pivot_min) begin
        float_skipped[v.case_id]++;
        continue;
      end
      compared++;
      tol_r = R_ABS + R_COND * amax / rho + R_REL * amax;
      tol_q = QH_ABS + QH_COND * 16384.0 / rho;
      for (int j = k; j < n; j++) begin
        real re;
        real im;
        real want_re;
        real want_im;
        row_r(row, k, j, re, im);
        want_re = clip_r(v.r[k][j][0]);
        want_im = clip_r(v.r[k][j][1]);
        if (v.mmse != 0 && j == k && v.zero_diag[k] != 0) want_re = 0.0;
        if (magnitude(re - want_re, im - want_im) > tol_r) begin
          fail(idx, CHK_FLOAT_R, $sformatf(
               "R[%0d][%0d] (%0.0f, %0.0f), float (%0.1f, %0.1f), tol %0.1f",
               k,
               j,
               re,
               im,
               want_re,
               want_im,
               tol_r
               ));
        end
      end
      for (int i = 0; i < RX; i++) begin
        real re;
        real im;
        re = real'(field(row.qh[k][i], 0));
        im = real'(field(row.qh[k][i], 1));
        if (magnitude(re - v.q[k][i][0], im - v.q[k][i][1]) > tol_q) begin
          fail(idx, CHK_FLOAT_QH, $sformatf(
               "qh[%0d][%0d] (%0.0f, %0.0f), float (%0.1f, %0.1f), tol %0.1f",
               k,
               i,
               re,
               im,
               v.q[k][i][0],
               v.q[k][i][1],
               tol_q
               ));
        end
      end
    end

    // Q^H Q and Q^H A
    // Zero-forcing Q^H is unitary and reproduces R. In MMSE mode it is the
    // antenna part of a unitary matrix, so both are compared with the float
    // QR's over the rows compared above, within the Q^H error of the
    // weakest pivot.
    rows = n;
    gram_tol = UNITARY_TOL;
    recon_tol = RECON_ABS + RECON_REL * amax;
    if (v.mmse != 0) begin
      real q_err;
      rows  = compared;
      q_err = rows > 0 ? (QH_ABS + QH_COND * 16384.0 / rho) / 16384.0 : 0.0;
      gram_tol += 2.0 * q_err;
      recon_tol += q_err * amax;
    end
    for (int k = 0; k < rows; k++) begin
      for (int l = 0; l < rows; l++) begin
        real re;
        real im;
        real want_re;
        real want_im;
        re = 0.0;
        im = 0.0;
        want_re = (k == l) ? 1.0 : 0.0;
        want_im = 0.0;
        if (v.mmse != 0) begin
          want_re = 0.0;
          for (int i = 0; i < RX; i++) begin
            want_re += (v.q[k][i][0] * v.q[l][i][0] + v.q[k][i][1] * v.q[l][i][1]) / 2.0 ** 28;
            want_im += (v.q[k][i][1] * v.q[l][i][0] - v.q[k][i][0] * v.q[l][i][1]) / 2.0 ** 28;
          end
        end
        for (int i = 0; i < RX; i++) begin
          real ar;
          real ai;
          real br;
          real bi;
          ar = real'(field(row.qh[k][i], 0)) / 16384.0;
          ai = real'(field(row.qh[k][i], 1)) / 16384.0;
          br = real'(field(row.qh[l][i], 0)) / 16384.0;
          bi = real'(field(row.qh[l][i], 1)) / 16384.0;
          re += ar * br + ai * bi;
          im += ai * br - ar * bi;
        end
        if (magnitude(re - want_re, im - want_im) > gram_tol) begin
          fail(idx, CHK_UNITARY, $sformatf(
               "(Q^H Q)[%0d][%0d] off by %0.2e", k, l, magnitude(re - want_re, im - want_im)));
        end
      end
    end

    for (int k = 0; k < rows; k++) begin
      for (int j = 0; j < n; j++) begin
        real re;
        real im;
        real er;
        real ei;
        re = 0.0;
        im = 0.0;
        er = 0.0;
        ei = 0.0;
        for (int i = 0; i < RX; i++) begin
          real qr_;
          real qi;
          qr_ = real'(field(row.qh[k][i], 0)) / 16384.0;
          qi  = real'(field(row.qh[k][i], 1)) / 16384.0;
          re += qr_ * v.a[i][j][0] - qi * v.a[i][j][1];
          im += qr_ * v.a[i][j][1] + qi * v.a[i][j][0];
          if (v.mmse != 0) begin
            er += (v.q[k][i][0] * v.a[i][j][0] - v.q[k][i][1] * v.a[i][j][1]) / 16384.0;
            ei += (v.q[k][i][0] * v.a[i][j][1] + v.q[k][i][1] * v.a[i][j][0]) / 16384.0;
          end
        end
        if (v.mmse != 0) begin
          er = clip_r(er);
          ei = clip_r(ei);
        end else if (j >= k) begin
          row_r(row, k, j, er, ei);
        end
        if (magnitude(clip_r(re) - er, clip_r(im) - ei) > recon_tol) begin
          fail(idx, CHK_RECON, $sformatf(
               "(Q^H A)[%0d][%0d] (%0.1f, %0.1f), expected (%0.1f, %0.1f)", k, j, re, im, er, ei));
        end
      end
    end
  endfunction

  // monitor and scoreboard

  int     offered;
  bit     taken;
  bit     driving_done;
  bit     reset_phase;

  longint cycle;
  int     pending          [ $];
  longint accept_cycle     [ $];
  longint previous_accept;
  int     latency_min;
  int     latency_max;
  int     outputs;
  bit     ready_low_q;
  int     handshake_errors;
  int     accepted;
  int     flushed;
  int     reset_outputs;
  int     reset_errors;
  // full-rate measurement: matrices offered back to back
  longint burst_first      [];
  longint burst_last       [];
  int     burst_count      [];

  initial begin
    cycle            = 0;
    previous_accept  = -10;
    latency_min      = 1 << 30;
    latency_max      = 0;
    outputs          = 0;
    ready_low_q      = 1'b0;
    handshake_errors = 0;
    taken            = 1'b0;
    accepted         = 0;
    flushed          = 0;
    reset_outputs    = 0;
    reset_errors     = 0;
  end

  always @(posedge clk) begin
    cycle++;
    taken = rst_n && in_valid && in_ready;

    // reset drops every matrix in flight
    if (!rst_n) begin
      flushed += pending.size();
      pending.delete();
      accept_cycle.delete();
      if (in_ready || out_valid) begin
        reset_errors++;
        $display("  reset: in_ready or out_valid high in reset at %0d", cycle);
      end
    end

    if (rst_n) begin
      // in_ready low at most every other cycle, never two accepts in a row
      if (!in_ready && ready_low_q) begin
        handshake_errors++;
        $display("  handshake: in_ready low in two consecutive cycles at %0d", cycle);
      end
      ready_low_q = !in_ready;

      if (taken) begin
        vector_t v;
        v = vectors[offered];
        if (cycle - previous_accept < 2) begin
          handshake_errors++;
          $display("  handshake: accepts in consecutive cycles at %0d", cycle);
        end
        previous_accept = cycle;
        accepted++;
        pending.push_back(offered);
        accept_cycle.push_back(cycle);
        if (v.mode == 0 && !reset_phase) begin
          if (burst_first.size() == 0) begin
            burst_first = new[case_names.size()];
            burst_last  = new[case_names.size()];
            burst_count = new[case_names.size()];
            foreach (burst_count[c]) burst_count[c] = 0;
          end
          if (burst_count[v.case_id] == 0) burst_first[v.case_id] = cycle;
          burst_last[v.case_id] = cycle;
          burst_count[v.case_id]++;
        end
      end

      if (out_valid) begin
        if (pending.size() == 0) begin
          handshake_errors++;
          $display("  output without a pending matrix at %0d", cycle);
        end else begin
          int     idx;
          longint start;
          int     latency;
          idx     = pending.pop_front();
          start   = accept_cycle.pop_front();
          latency = int'(cycle - start);
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          matrices[vectors[idx].case_id]++;
          outputs++;
          if (reset_phase) reset_outputs++;
          check_row(idx, out_rsp);
        end
      end
    end
  end

  // driver: negedge updates, one matrix at a time, held until taken


  initial begin
    string folder;
    int    seed;
    if (!$value$plusargs("CASES=%s", folder)) folder = "build/qr";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_vectors({folder, "/qr_vectors.txt"}, {folder, "/qr_cases.txt"});
    failures      = new[case_names.size()];
    matrices      = new[case_names.size()];
    float_skipped = new[case_names.size()];
    foreach (failures[c]) begin
      for (int x = 0; x < CHK_COUNT; x++) failures[c][x] = 0;
      matrices[c]      = 0;
      float_skipped[c] = 0;
    end

    // a falling edge, so the asynchronous reset acts whatever the start state
    rst_n        = 1'b1;
    in_valid     = 1'b0;
    in_req       = '0;
    offered      = -1;
    driving_done = 1'b0;
    reset_phase  = 1'b0;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    for (int idx = 0; idx < vectors.size(); idx++) begin
      if (vectors[idx].mode == 1) begin
        int gap;
        gap = $urandom_range(MAX_GAP, 0);
        if (gap > 0) begin
          in_valid = 1'b0;
          in_req   = noise();
          repeat (gap) @(negedge clk);
        end
      end
      in_valid = 1'b1;
      in_req   = to_request(vectors[idx]);
      offered  = idx;
      do @(negedge clk); while (!taken);
    end
    in_valid = 1'b0;
    in_req   = noise();
    wait (pending.size() == 0);
    repeat (4) @(negedge clk);

    // reset in mid-traffic, with the next matrix offered through it
    reset_phase = 1'b1;
    for (int idx = 0; idx < RESET_BURST; idx++) begin
      in_valid = 1'b1;
      in_req   = to_request(vectors[idx]);
      offered  = idx;
      if (idx == RESET_AT) begin
        rst_n = 1'b0;
        repeat (RESET_CYCLES) @(negedge clk);
        rst_n = 1'b1;
      end
      do @(negedge clk); while (!taken);
    end
    in_valid = 1'b0;
    in_req = noise();
    driving_done = 1'b1;
  end

  // results

  initial begin
    int passed;
    int failed;
    wait (driving_done);
    fork
      wait (pending.size() == 0);
      begin
        repeat (TIMEOUT) @(posedge clk);
        $display("FAIL: timeout with %0d matrices outstanding", pending.size());
      end
    join_any
    disable fork;
    repeat (4) @(posedge clk);

    passed = 0;
    failed = 0;
    $display("");
    foreach (case_names[c]) begin
      int errors;
      errors = 0;
      for (int x = 0; x < CHK_COUNT; x++) errors += failures[c][x];
      $display("%s: %s %4d matrices, %0d rows left to the exact checks only",
               errors == 0 && matrices[c] > 0 ? "PASS" : "FAIL", case_names[c], matrices[c],
               float_skipped[c]);
      if (errors == 0 && matrices[c] > 0) passed++;
      else failed++;
    end
    for (int x = 0; x < CHK_COUNT; x++) begin
      int errors;
      errors = 0;
      foreach (case_names[c]) errors += failures[c][x];
      $display("%s: check %s (%0d errors)", errors == 0 ? "PASS" : "FAIL", check_name[x], errors);
      if (errors == 0) passed++;
      else failed++;
    end

    if (outputs == accepted - flushed && pending.size() == 0
        && accepted == vectors.size() + RESET_BURST) begin
      $display("PASS: every accepted matrix left once, in order (%0d)", outputs);
      passed++;
    end else begin
      $display("FAIL: %0d matrices left of %0d accepted, %0d dropped by reset", outputs, accepted,
               flushed);
      failed++;
    end

    if (reset_errors == 0 && flushed > 0 && reset_outputs == RESET_BURST - flushed) begin
      $display("PASS: reset in mid-traffic dropped %0d matrices in flight, %0d checked after it",
               flushed, reset_outputs - (RESET_AT - flushed));
      passed++;
    end else begin
      $display("FAIL: reset in mid-traffic (%0d errors, %0d dropped, %0d rows)", reset_errors,
               flushed, reset_outputs);
      failed++;
    end

    if (handshake_errors == 0) begin
      $display("PASS: handshake, in_ready low at most every other cycle");
      passed++;
    end else begin
      $display("FAIL: handshake (%0d errors)", handshake_errors);
      failed++;
    end

    foreach (burst_count[c]) begin
      if (burst_count[c] > 1) begin
        real rate;
        rate = real'(burst_count[c] - 1) / real'(burst_last[c] - burst_first[c]);
        $display("%s: rate %s %0.3f matrices per cycle offered every cycle",
                 rate == 0.5 ? "PASS" : "FAIL", case_names[c], rate);
        if (rate == 0.5) passed++;
        else failed++;
      end
    end

    if (latency_min == latency_max && latency_max == QR_LATENCY
        && latency_max <= BB_QR_MAX_LAT) begin
      $display("PASS: latency fixed at %0d cycles (min %0d, max %0d, limit %0d)", latency_max,
               latency_min, latency_max, BB_QR_MAX_LAT);
      passed++;
    end else begin
      $display("FAIL: latency min %0d max %0d, design constant %0d, limit %0d", latency_min,
               latency_max, QR_LATENCY, BB_QR_MAX_LAT);
      failed++;
    end

    $display("bb_qr_tb: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "bb_qr_tb failed");
    $finish;
  end

endmodule
