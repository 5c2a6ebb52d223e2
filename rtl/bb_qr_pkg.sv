// Sorted QR word types, schedule and CORDIC helpers
package bb_qr_pkg;

  import bb_pkg::*;

  localparam int unsigned QR_W = BB_CORDIC_W;
  localparam int unsigned QR_ANTENNAS = BB_ANTENNAS;
  localparam int unsigned QR_COLS = BB_STREAMS;
  // one row per antenna, then one per stream for the regularization
  localparam int unsigned QR_ROWS = QR_ANTENNAS + QR_COLS;
  localparam int unsigned QR_IDX_W = $clog2(QR_ROWS);
  localparam int unsigned QR_COL_W = $clog2(QR_COLS);
  // rows below QR_MIN_RX are present in every matrix
  localparam int unsigned QR_MIN_RX = int'(BB_NRX_4);

  // The working matrix has the H columns and then one Q^H column per antenna.
  // It travels as two halves of QR_HALF columns on consecutive cycles.
  localparam int unsigned QR_WIDE = QR_COLS + QR_ANTENNAS;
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

  // regularization d of the working matrix and d^2 at the norm's scale
  localparam int unsigned QR_D_W = 14;
  localparam int unsigned QR_D2_W = QR_SQ_LO_W;

  // norms: squares of two antennas form a quad, the quads form the norm
  // Quad 0 also takes d^2, which needs the third carry bit.
  localparam int unsigned QR_QUADS = (QR_ANTENNAS + 1) / 2;
  localparam int unsigned QR_QUAD_LO_W = QR_SQ_LO_W + 3;
  localparam int unsigned QR_QUAD_HI_W = QR_SQ_HI_W + 2;
  localparam int unsigned QR_SQUARES_LOG = $clog2(2 * QR_ANTENNAS);
  localparam int unsigned QR_NORM_LO_W = QR_SQ_LO_W;
  localparam int unsigned QR_NORM_HI_W = QR_SQ_HI_W + QR_SQUARES_LOG;
  // 2 QR_ANTENNAS squares of 2^(2 QR_A_W - 2) at most, and d^2 below one unit
  // of the high field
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

  // Givens schedule
  // Row i works on columns 0 to min(i, QR_COLS - 1). At each column it takes
  // a phase vectoring, then waits in its column's list until it is the second
  // row of a pair. Every step first pairs, per column, the listed rows that
  // took their phase in an earlier step in ascending order, and then gives
  // every other row that still needs it its phase vectoring.
  localparam int unsigned QR_MAX_STEPS = 4 * QR_ROWS;
  localparam int unsigned QR_STEP_W = $clog2(QR_MAX_STEPS + 1);

  typedef logic [QR_MAX_STEPS-1:0][QR_ROWS-1:0] qr_plan_rows_t;
  typedef logic [QR_MAX_STEPS-1:0][QR_ROWS-1:0][QR_COL_W-1:0] qr_plan_col_t;
  typedef logic [QR_MAX_STEPS-1:0][QR_ROWS-1:0][QR_IDX_W-1:0] qr_plan_partner_t;

  typedef struct packed {
    logic [QR_STEP_W-1:0] steps;
    qr_plan_rows_t        phase;    // row takes a phase vectoring
    qr_plan_rows_t        lead;     // row is the first of a pair
    qr_plan_col_t         col;      // column of the row's operation
    qr_plan_partner_t     partner;  // second row of the pair a row leads
  } qr_plan_t;

  function automatic qr_plan_t qr_plan();
    qr_plan_t                              plan;
    logic        [QR_ROWS-1:0][QR_COL_W:0] at;
    logic        [QR_ROWS-1:0]             phased;
    logic        [QR_ROWS-1:0]             done;
    logic        [QR_ROWS-1:0]             busy;
    logic        [QR_ROWS-1:0]             second;
    int                                    first;
    int unsigned                           last_col;
    plan   = '0;
    at     = '0;
    phased = '0;
    done   = '0;
    for (int unsigned step = 0; step < QR_MAX_STEPS; step++) begin
      busy   = '0;
      second = '0;

      // pairs of each column
      for (int unsigned k = 0; k < QR_COLS; k++) begin
        first = -1;
        for (int unsigned row = 0; row < QR_ROWS; row++) begin
          if (!done[row] && int'(at[row]) == k && phased[row]) begin
            if (first < 0) begin
              first = row;
            end else begin
              plan.lead[step][first]    = 1'b1;
              plan.col[step][first]     = QR_COL_W'(k);
              plan.partner[step][first] = QR_IDX_W'(row);
              busy[first]               = 1'b1;
              busy[row]                 = 1'b1;
              second[row]               = 1'b1;
              first                     = -1;
            end
          end
        end
      end

      // phase vectorings
      for (int unsigned row = 0; row < QR_ROWS; row++) begin
        if (!done[row] && !phased[row] && !busy[row]) begin
          plan.phase[step][row] = 1'b1;
          plan.col[step][row]   = QR_COL_W'(at[row]);
          busy[row]             = 1'b1;
        end
      end

      // a second row moves to its next column or is done
      for (int unsigned row = 0; row < QR_ROWS; row++) begin
        last_col = (row < QR_COLS) ? row : QR_COLS - 1;
        if (plan.phase[step][row]) phased[row] = 1'b1;
        if (second[row]) begin
          if (int'(at[row]) < last_col) begin
            at[row]     = at[row] + 1'b1;
            phased[row] = 1'b0;
          end else begin
            done[row] = 1'b1;
          end
        end
      end

      if (busy != '0) plan.steps = QR_STEP_W'(step + 1);
    end
    return plan;
  endfunction

  localparam qr_plan_t QR_PLAN = qr_plan();
  localparam int unsigned QR_STEPS = int'(QR_PLAN.steps);

  typedef logic [QR_STEPS-1:0][QR_ROWS-1:0] qr_op_rows_t;
  typedef logic [QR_STEPS-1:0][QR_ROWS-1:0][QR_COL_W-1:0] qr_op_col_t;
  typedef logic [QR_STEPS-1:0][QR_ROWS-1:0][QR_IDX_W-1:0] qr_op_partner_t;

  localparam qr_op_rows_t OP_PHASE = QR_PLAN.phase[QR_STEPS-1:0];
  localparam qr_op_rows_t OP_LEAD = QR_PLAN.lead[QR_STEPS-1:0];
  localparam qr_op_col_t OP_COL = QR_PLAN.col[QR_STEPS-1:0];
  localparam qr_op_partner_t OP_PARTNER = QR_PLAN.partner[QR_STEPS-1:0];

  // rows that are the second row of a pair, and the first row of the pair
  // of such a row
  function automatic logic [QR_ROWS-1:0] qr_second_rows(
      input logic [QR_ROWS-1:0] lead, input logic [QR_ROWS-1:0][QR_IDX_W-1:0] partner);
    logic [QR_ROWS-1:0] rows;
    rows = '0;
    for (int unsigned row = 0; row < QR_ROWS; row++) begin
      if (lead[row]) rows[partner[row]] = 1'b1;
    end
    return rows;
  endfunction

  function automatic int unsigned qr_first_row(input logic [QR_ROWS-1:0] lead,
                                               input logic [QR_ROWS-1:0][QR_IDX_W-1:0] partner,
                                               input int unsigned second);
    int unsigned first;
    first = 0;
    for (int unsigned row = 0; row < QR_ROWS; row++) begin
      if (lead[row] && int'(partner[row]) == second) first = row;
    end
    return first;
  endfunction

  // Shape of the schedule: every row in at most one operation per step, the
  // first row of each pair the lower one, no operation right of its row's
  // diagonal, and for 12 rows and 4 columns the figures and first steps of
  // the specification.
  function automatic logic qr_schedule_ok();
    logic                      ok;
    logic        [QR_ROWS-1:0] partners;
    int unsigned               phases;
    int unsigned               pairs;
    ok     = QR_STEPS > 0 && QR_STEPS <= QR_MAX_STEPS - 1;
    phases = 0;
    pairs  = 0;
    for (int unsigned n = 0; n < QR_STEPS; n++) begin
      partners = qr_second_rows(OP_LEAD[n], OP_PARTNER[n]);
      ok &= (OP_PHASE[n] & OP_LEAD[n]) == '0;
      ok &= ((OP_PHASE[n] | OP_LEAD[n]) & partners) == '0;
      for (int unsigned row = 0; row < QR_ROWS; row++) begin
        phases += int'(OP_PHASE[n][row]);
        pairs += int'(OP_LEAD[n][row]);
        if (OP_LEAD[n][row]) begin
          ok &= int'(OP_PARTNER[n][row]) > row;
          ok &= int'(OP_COL[n][row]) <= row;
        end
        if (OP_PHASE[n][row]) ok &= int'(OP_COL[n][row]) <= row;
      end
      // one pair per second row
      for (int unsigned row = 0; row < QR_ROWS; row++) begin
        for (int unsigned other = row + 1; other < QR_ROWS; other++) begin
          ok &= !(OP_LEAD[n][row] && OP_LEAD[n][other] && OP_PARTNER[n][row] == OP_PARTNER[n][other]);
        end
      end
    end
    if (QR_ROWS == 12 && QR_COLS == 4) begin
      ok &= QR_STEPS == 14 && phases == 42 && pairs == 38;
      ok &= OP_PHASE[0] == 12'hfff && OP_LEAD[0] == '0 && OP_COL[0] == '0;
      ok &= OP_PHASE[1] == '0 && OP_LEAD[1] == 12'b0101_0101_0101;
      ok &= OP_PHASE[2] == 12'b1010_1010_1010 && OP_LEAD[2] == 12'b0001_0001_0001;
      for (int unsigned row = 0; row < QR_ROWS; row += 2) begin
        ok &= int'(OP_PARTNER[1][row]) == row + 1 && OP_COL[1][row] == '0;
        ok &= int'(OP_COL[2][row+1]) == 1;
      end
      for (int unsigned row = 0; row < QR_ROWS; row += 4) begin
        ok &= int'(OP_PARTNER[2][row]) == row + 2 && OP_COL[2][row] == '0;
      end
    end
    return ok;
  endfunction

  // pipeline depths
  localparam int unsigned QR_SCALE_LAT = 8;
  localparam int unsigned QR_SORT_LAT = 2;
  localparam int unsigned QR_STAGES = 10;  // pre-rotation and 16 iterations
  localparam int unsigned QR_GAIN_LAT = 2;
  localparam int unsigned QR_OP_LAT = QR_STAGES + QR_GAIN_LAT;
  localparam int unsigned QR_ROW_LAT = 2;
  localparam int unsigned QR_LATENCY = QR_SCALE_LAT + QR_SORT_LAT + QR_STEPS * QR_OP_LAT + QR_ROW_LAT;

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
  typedef qr_a_row_t [QR_ANTENNAS-1:0] qr_a_mat_t;

  // column norm, kept as two fields so no compare spans the whole norm
  typedef struct packed {
    logic [QR_NORM_HI_W-1:0] hi;
    logic [QR_NORM_LO_W-1:0] lo;
  } qr_norm_t;

  // request fields that travel with the matrix, user order
  typedef struct packed {
    logic                                mmse;
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods;
    logic [BB_NRX_W-1:0]                 n_rx;
    logic [2:0]                          n_streams;
    logic                                bank;
    logic [BB_SC_W-1:0]                  addr;
  } qr_meta_t;

  typedef struct packed {
    logic                                mmse;
    logic [QR_ROWS-1:0]                  rows;       // present rows
    logic [BB_STREAMS-1:0]               zero_norm;  // sorted order
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods;       // sorted order
    logic [BB_STREAMS-1:0][1:0]          perm;
    logic [2:0]                          n_streams;
    logic                                bank;
    logic [BB_SC_W-1:0]                  addr;
  } qr_side_t;

  // half and position of column c of the working matrix
  function automatic logic qr_in_trail(input int unsigned col);
    return col >= QR_HALF;
  endfunction

  function automatic int unsigned qr_half_pos(input int unsigned col);
    return (col >= QR_HALF) ? col - QR_HALF : col;
  endfunction

  // Q^H side of the working matrix before the first rotation, on the
  // antenna rows below n_rx
  function automatic qr_half_t qr_identity(input logic trail, input logic [BB_NRX_W-1:0] n_rx);
    qr_half_t result;
    result = '0;
    for (int unsigned row = 0; row < QR_ANTENNAS; row++) begin
      if (qr_in_trail(QR_COLS + row) == trail && row < int'(n_rx)) begin
        result[row][qr_half_pos(QR_COLS + row)].re = qr_word_t'(QR_ONE);
      end
    end
    return result;
  endfunction

  // antennas below n_rx are present
  function automatic logic [QR_ANTENNAS-1:0] qr_present_antennas(input logic [BB_NRX_W-1:0] n_rx);
    logic [QR_ANTENNAS-1:0] antennas;
    for (int unsigned antenna = 0; antenna < QR_ANTENNAS; antenna++) begin
      antennas[antenna] = antenna < int'(n_rx);
    end
    return antennas;
  endfunction

  // rows below n_rx are present, and in MMSE mode the n_streams D rows after them
  function automatic logic [QR_ROWS-1:0] qr_present_rows(
      input logic [BB_NRX_W-1:0] n_rx, input logic [2:0] n_streams, input logic mmse);
    logic        [QR_ROWS-1:0] rows;
    int unsigned               count;
    count = int'(n_rx) + (mmse ? int'(n_streams) : 0);
    for (int unsigned row = 0; row < QR_ROWS; row++) begin
      rows[row] = row < count;
    end
    return rows;
  endfunction

  // regularization of a stream: D in the working format, D2 at the norm's scale
  function automatic logic [QR_D_W-1:0] qr_mmse_d(input logic [BB_MOD_W-1:0] mod);
    case (mod)
      BB_QPSK:    return 14'd11585;
      BB_QAM16:   return 14'd5181;
      BB_QAM64:   return 14'd2528;
      BB_QAM256:  return 14'd1257;
      BB_QAM1024: return 14'd628;
      default:    return 14'd314;
    endcase
  endfunction

  function automatic logic [QR_D2_W-1:0] qr_mmse_d2(input logic [BB_MOD_W-1:0] mod);
    case (mod)
      BB_QPSK:    return 20'd524289;
      BB_QAM16:   return 20'd104855;
      BB_QAM64:   return 20'd24964;
      BB_QAM256:  return 20'd6167;
      BB_QAM1024: return 20'd1538;
      default:    return 20'd384;
    endcase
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
