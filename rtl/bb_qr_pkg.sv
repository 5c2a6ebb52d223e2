// Sorted QR word types, schedule and CORDIC helpers
package bb_qr_pkg;

  import bb_pkg::*;

  localparam int unsigned QR_W = BB_CORDIC_W;
  localparam int unsigned QR_ROWS = BB_ANTENNAS;
  localparam int unsigned QR_COLS = BB_STREAMS;
  localparam int unsigned QR_IDX_W = $clog2(QR_ROWS);
  localparam int unsigned QR_COL_W = $clog2(QR_COLS);
  // rows at or above QR_MIN_RX are absent when n_rx is QR_MIN_RX
  localparam int unsigned QR_MIN_RX = int'(BB_NRX_4);

  // The working matrix has the H columns and then one Q^H column per row.
  // It travels as two halves of QR_HALF columns on consecutive cycles.
  localparam int unsigned QR_WIDE = QR_COLS + QR_ROWS;
  localparam int unsigned QR_HALF = (QR_WIDE + 1) / 2;

  localparam int unsigned QR_A_W = BB_A_W;  // scaled channel, BB_R_FRAC fraction bits
  localparam int unsigned QR_PROD_W = BB_SAMPLE_W + BB_G_W + 1;
  localparam int unsigned QR_A_SHIFT = 15 + 8 - BB_R_FRAC;  // h * gc to a at exponent 0
  // 4096-QAM keeps extra fraction bits in its gain, because its NORM is small
  localparam int unsigned QR_GC_EXTRA = 5;
  localparam int unsigned QR_SQ_W = 2 * QR_A_W - 1;  // a^2 <= 2^(2 QR_A_W - 2)
  localparam int unsigned QR_A_LO_W = QR_A_W / 2;  // a = a_hi * 2^QR_A_LO_W + a_lo
  localparam int unsigned QR_A_HI_W = QR_A_W - QR_A_LO_W;
  localparam int unsigned QR_SQ_LO_W = QR_A_W;
  localparam int unsigned QR_SQ_HI_W = QR_SQ_W - QR_SQ_LO_W;

  // norms: squares of two antennas form a quad, the quads form the norm
  localparam int unsigned QR_QUADS = (QR_ROWS + 1) / 2;
  localparam int unsigned QR_QUAD_LO_W = QR_SQ_LO_W + 2;
  localparam int unsigned QR_QUAD_HI_W = QR_SQ_HI_W + 2;
  localparam int unsigned QR_SQUARES_LOG = $clog2(2 * QR_ROWS);
  localparam int unsigned QR_NORM_LO_W = QR_SQ_LO_W;
  localparam int unsigned QR_NORM_HI_W = QR_SQ_HI_W + QR_SQUARES_LOG;
  // 2 QR_ROWS squares of 2^(2 QR_A_W - 2) at most
  localparam longint unsigned QR_NORM_HI_MAX = 64'(1) << (2 * QR_A_W - 2 + QR_SQUARES_LOG
                                                        - QR_SQ_LO_W);
  localparam int unsigned QR_RANK_W = QR_COL_W;
  localparam int unsigned QR_GUARD = BB_CORDIC_GUARD;  // fraction bits below the outputs
  localparam int unsigned QR_ONE = 1 << (16 + QR_GUARD);  // Q^H side, 20 fraction bits

  // gain correction operand widths: z * 39797 = low + (high << 10)
  localparam int unsigned QR_GAIN_SPLIT = 10;
  localparam int unsigned QR_GAIN_LO_W = QR_W + 8;
  localparam int unsigned QR_GAIN_HI_W = QR_W + 6;
  localparam int unsigned QR_GAIN_SUM_W = QR_W + 7;

  // Givens rounds that reduce a list of rows to one
  function automatic int unsigned qr_rounds(input int unsigned rows);
    int unsigned count;
    int unsigned left;
    count = 0;
    left  = rows;
    while (left > 1) begin
      left  = (left + 1) / 2;
      count = count + 1;
    end
    return count;
  endfunction

  // operations of the schedule: per column a phase step and its rounds
  function automatic int unsigned qr_op_count(input int unsigned rows);
    int unsigned count;
    count = 0;
    for (int unsigned k = 0; k < QR_COLS && k < rows; k++) begin
      count = count + 1 + qr_rounds(rows - k);
    end
    return count;
  endfunction

  // column and round of operation n, round 0 being the phase step
  function automatic int unsigned qr_op_col(input int unsigned rows, input int unsigned n);
    int unsigned first;
    first = 0;
    for (int unsigned k = 0; k < QR_COLS && k < rows; k++) begin
      if (n < first + 1 + qr_rounds(rows - k)) return k;
      first = first + 1 + qr_rounds(rows - k);
    end
    return 0;
  endfunction

  function automatic int unsigned qr_op_round(input int unsigned rows, input int unsigned n);
    int unsigned first;
    first = 0;
    for (int unsigned k = 0; k < QR_COLS && k < rows; k++) begin
      if (n < first + 1 + qr_rounds(rows - k)) return n - first;
      first = first + 1 + qr_rounds(rows - k);
    end
    return 0;
  endfunction

  // After round r - 1 the list holds rows k, k + 2^(r-1), k + 2 * 2^(r-1) and
  // so on, so round r pairs row k + m 2^r with the row 2^(r-1) below it.
  function automatic logic qr_op_leads(input int unsigned rows, input int unsigned n,
                                       input int unsigned row);
    int unsigned col;
    int unsigned round;
    col   = qr_op_col(rows, n);
    round = qr_op_round(rows, n);
    if (row < col || row >= rows) return 1'b0;
    if (round == 0) return 1'b1;
    return (row - col) % (1 << round) == 0 && row + (1 << (round - 1)) < rows;
  endfunction

  function automatic int unsigned qr_op_partner(input int unsigned rows, input int unsigned n,
                                                input int unsigned row);
    if (qr_op_round(rows, n) == 0 || !qr_op_leads(rows, n, row)) return 0;
    return row + (1 << (qr_op_round(rows, n) - 1));
  endfunction

  localparam int unsigned QR_OPS = qr_op_count(QR_ROWS);

  // pipeline depths
  localparam int unsigned QR_SCALE_LAT = 8;
  localparam int unsigned QR_SORT_LAT = 2;
  localparam int unsigned QR_STAGES = 10;  // pre-rotation and 16 iterations
  localparam int unsigned QR_GAIN_LAT = 2;
  localparam int unsigned QR_OP_LAT = QR_STAGES + QR_GAIN_LAT;
  localparam int unsigned QR_ROW_LAT = 2;
  localparam int unsigned QR_LATENCY = QR_SCALE_LAT + QR_SORT_LAT + QR_OPS * QR_OP_LAT + QR_ROW_LAT;

  typedef logic signed [QR_W-1:0] qr_word_t;

  typedef struct packed {
    qr_word_t im;
    qr_word_t re;
  } qr_cplx_t;

  // one half of the working matrix
  typedef qr_cplx_t [QR_HALF-1:0] qr_row_t;
  typedef qr_row_t [QR_ROWS-1:0] qr_half_t;

  // pair under rotation
  typedef struct packed {
    qr_word_t v;
    qr_word_t u;
  } qr_pair_t;

  // micro-rotation directions for one rotation stage
  typedef struct packed {
    logic       pos;  // pre-rotation by +90 degrees
    logic       neg;  // pre-rotation by -90 degrees
    logic [1:0] d;    // d[0] first iteration of the stage, d[1] second
  } qr_dir_t;

  // scaled channel a[i][j]
  typedef logic signed [QR_A_W-1:0] qr_a_word_t;

  typedef struct packed {
    qr_a_word_t im;
    qr_a_word_t re;
  } qr_a_cplx_t;

  typedef qr_a_cplx_t [QR_COLS-1:0] qr_a_row_t;
  typedef qr_a_row_t [QR_ROWS-1:0] qr_a_mat_t;

  // column norm, kept as two fields so no compare spans the whole norm
  typedef struct packed {
    logic [QR_NORM_HI_W-1:0] hi;
    logic [QR_NORM_LO_W-1:0] lo;
  } qr_norm_t;

  // request fields that travel with the matrix, user order
  typedef struct packed {
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods;
    logic [BB_NRX_W-1:0]                 n_rx;
    logic [2:0]                          n_streams;
    logic                                bank;
    logic [BB_SC_W-1:0]                  addr;
  } qr_meta_t;

  typedef struct packed {
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods;       // sorted order
    logic [BB_STREAMS-1:0][1:0]          perm;
    logic [BB_NRX_W-1:0]                 n_rx;
    logic [2:0]                          n_streams;
    logic                                bank;
    logic [BB_SC_W-1:0]                  addr;
  } qr_side_t;

  // Givens schedule, one entry per CORDIC operation. A phase step works on
  // every LEAD row. A Givens step pairs each LEAD row p with PARTNER[p].
  typedef logic [QR_OPS-1:0] qr_op_phase_t;
  typedef logic [QR_OPS-1:0][QR_COL_W-1:0] qr_op_col_t;
  typedef logic [QR_OPS-1:0][QR_ROWS-1:0] qr_op_lead_t;
  typedef logic [QR_OPS-1:0][QR_ROWS-1:0][QR_IDX_W-1:0] qr_op_partner_t;

  function automatic qr_op_phase_t qr_phase_table();
    qr_op_phase_t table_out;
    for (int unsigned n = 0; n < QR_OPS; n++) begin
      table_out[n] = qr_op_round(QR_ROWS, n) == 0;
    end
    return table_out;
  endfunction

  function automatic qr_op_col_t qr_col_table();
    qr_op_col_t table_out;
    for (int unsigned n = 0; n < QR_OPS; n++) begin
      table_out[n] = QR_COL_W'(qr_op_col(QR_ROWS, n));
    end
    return table_out;
  endfunction

  function automatic qr_op_lead_t qr_lead_table();
    qr_op_lead_t table_out;
    for (int unsigned n = 0; n < QR_OPS; n++) begin
      for (int unsigned row = 0; row < QR_ROWS; row++) begin
        table_out[n][row] = qr_op_leads(QR_ROWS, n, row);
      end
    end
    return table_out;
  endfunction

  function automatic qr_op_partner_t qr_partner_table();
    qr_op_partner_t table_out;
    for (int unsigned n = 0; n < QR_OPS; n++) begin
      for (int unsigned row = 0; row < QR_ROWS; row++) begin
        table_out[n][row] = QR_IDX_W'(qr_op_partner(QR_ROWS, n, row));
      end
    end
    return table_out;
  endfunction

  localparam qr_op_phase_t OP_PHASE = qr_phase_table();
  localparam qr_op_col_t OP_COL = qr_col_table();
  localparam qr_op_lead_t OP_LEAD = qr_lead_table();
  localparam qr_op_partner_t OP_PARTNER = qr_partner_table();

  // schedule of the four-antenna array, which the rule must give for four rows
  localparam logic [8:0] FOUR_ROW_PHASE = 9'b101_001_001;
  localparam logic [8:0][1:0] FOUR_ROW_COL = {
    2'd3, 2'd2, 2'd2, 2'd1, 2'd1, 2'd1, 2'd0, 2'd0, 2'd0
  };
  localparam logic [8:0][3:0] FOUR_ROW_LEAD = {
    4'b1000, 4'b0100, 4'b1100, 4'b0010, 4'b0010, 4'b1110, 4'b0001, 4'b0101, 4'b1111
  };
  localparam logic [8:0][3:0][1:0] FOUR_ROW_PARTNER = {
    8'h00, 8'h30, 8'h00, 8'h0C, 8'h08, 8'h00, 8'h02, 8'h31, 8'h00
  };

  function automatic logic qr_four_row_schedule_ok();
    logic ok;
    ok = qr_op_count(4) == 9;
    for (int unsigned n = 0; n < 9; n++) begin
      ok &= (qr_op_round(4, n) == 0) == FOUR_ROW_PHASE[n];
      ok &= qr_op_col(4, n) == int'(FOUR_ROW_COL[n]);
      for (int unsigned row = 0; row < 4; row++) begin
        ok &= qr_op_leads(4, n, row) == FOUR_ROW_LEAD[n][row];
        ok &= qr_op_partner(4, n, row) == int'(FOUR_ROW_PARTNER[n][row]);
      end
    end
    return ok;
  endfunction

  // half and position of column c of the working matrix
  function automatic logic qr_in_trail(input int unsigned col);
    return col >= QR_HALF;
  endfunction

  function automatic int unsigned qr_half_pos(input int unsigned col);
    return (col >= QR_HALF) ? col - QR_HALF : col;
  endfunction

  // Q^H side of the working matrix before the first rotation
  function automatic qr_half_t qr_identity(input logic trail);
    qr_half_t result;
    result = '0;
    for (int unsigned row = 0; row < QR_ROWS; row++) begin
      if (qr_in_trail(QR_COLS + row) == trail) begin
        result[row][qr_half_pos(QR_COLS + row)].re = qr_word_t'(QR_ONE);
      end
    end
    return result;
  endfunction

  // rows below n_rx are present
  function automatic logic [QR_ROWS-1:0] qr_present_rows(input logic [BB_NRX_W-1:0] n_rx);
    logic [QR_ROWS-1:0] rows;
    for (int unsigned row = 0; row < QR_ROWS; row++) begin
      rows[row] = row < int'(n_rx);
    end
    return rows;
  endfunction

  // extra fraction bits of the gain of a column
  function automatic int unsigned qr_gc_extra(input logic [BB_MOD_W-1:0] mod);
    return (mod == BB_QAM4096) ? QR_GC_EXTRA : 0;
  endfunction

  // Iteration count and first iteration of rotation stage s. The first
  // 2 QR_STAGES - 16 stages take one iteration and the others two, because
  // the vectoring's early two-iteration stages are the hardest to time.
  function automatic int unsigned qr_rot_count(input int unsigned stage);
    return (stage < 2 * QR_STAGES - 16) ? 1 : 2;
  endfunction

  function automatic int unsigned qr_rot_first(input int unsigned stage);
    return (stage < 2 * QR_STAGES - 16) ? stage : 2 * stage - (2 * QR_STAGES - 16);
  endfunction

  // (u, v) to (v, -u) for pos, (-v, u) for neg
  function automatic qr_pair_t qr_pre(input qr_pair_t pair, input logic pos, input logic neg);
    qr_pair_t result;
    result = pair;
    if (pos) begin
      result.u = pair.v;
      result.v = -pair.u;
    end else if (neg) begin
      result.u = -pair.v;
      result.v = pair.u;
    end
    return result;
  endfunction

  function automatic qr_pair_t qr_iter(input qr_pair_t pair, input int unsigned shift,
                                       input logic d);
    qr_pair_t result;
    if (d) begin
      result.u = pair.u + (pair.v >>> shift);
      result.v = pair.v - (pair.u >>> shift);
    end else begin
      result.u = pair.u - (pair.v >>> shift);
      result.v = pair.v + (pair.u >>> shift);
    end
    return result;
  endfunction

  // range checks for assertions: the working words must never wrap
  function automatic logic qr_iter_fits(input qr_pair_t pair, input int unsigned shift,
                                        input logic d);
    logic signed [QR_W:0] u;
    logic signed [QR_W:0] v;
    if (d) begin
      u = (QR_W + 1)'(pair.u) + (QR_W + 1)'(pair.v >>> shift);
      v = (QR_W + 1)'(pair.v) - (QR_W + 1)'(pair.u >>> shift);
    end else begin
      u = (QR_W + 1)'(pair.u) - (QR_W + 1)'(pair.v >>> shift);
      v = (QR_W + 1)'(pair.v) + (QR_W + 1)'(pair.u >>> shift);
    end
    return u[QR_W] == u[QR_W-1] && v[QR_W] == v[QR_W-1];
  endfunction

  function automatic logic qr_pre_fits(input qr_pair_t pair, input logic pos, input logic neg);
    qr_word_t least;
    least = {1'b1, {(QR_W - 1) {1'b0}}};
    return !(pos && pair.u == least) && !(neg && pair.v == least);
  endfunction

  // word or its complement, so that -x is qr_flip(x, 1) + 1 inside a sum
  function automatic qr_word_t qr_flip(input qr_word_t word, input logic invert);
    return invert ? ~word : word;
  endfunction

  // sat16(round(word, shift)) of a working-matrix word, shift >= 1
  function automatic logic signed [BB_QH_W-1:0] qr_round_sat16(input qr_word_t word,
                                                               input int unsigned shift);
    logic signed [QR_W:0] rounded;
    rounded = (QR_W + 1)'(word) + (QR_W + 1)'(1 << (shift - 1));
    return qr_sat16(40'(rounded >>> shift));
  endfunction

  // sat21(round(word, shift)) of a working-matrix word to an R entry
  function automatic logic signed [BB_R_W-1:0] qr_round_sat_r(input qr_word_t word,
                                                              input int unsigned shift);
    logic signed [QR_W:0] rounded;
    rounded = (QR_W + 1)'(word) + (QR_W + 1)'(1 << (shift - 1));
    return qr_sat_r(40'(rounded >>> shift));
  endfunction

  function automatic logic signed [BB_QH_W-1:0] qr_sat16(input logic signed [39:0] value);
    if (value > 40'sd32767) return 16'sh7fff;
    if (value < -40'sd32768) return 16'sh8000;
    return value[BB_QH_W-1:0];
  endfunction

  function automatic logic signed [BB_R_W-1:0] qr_sat_r(input logic signed [39:0] value);
    if (value > 40'((1 << (BB_R_W - 1)) - 1)) return {1'b0, {(BB_R_W - 1) {1'b1}}};
    if (value < -40'(1 << (BB_R_W - 1))) return {1'b1, {(BB_R_W - 1) {1'b0}}};
    return value[BB_R_W-1:0];
  endfunction

  function automatic logic signed [QR_A_W-1:0] qr_sat_a(input logic signed [39:0] value);
    if (value > 40'((1 << (QR_A_W - 1)) - 1)) return {1'b0, {(QR_A_W - 1) {1'b1}}};
    if (value < -40'(1 << (QR_A_W - 1))) return {1'b1, {(QR_A_W - 1) {1'b0}}};
    return value[QR_A_W-1:0];
  endfunction

endpackage
