// Column scaling and sort keys.
//
// Each column is multiplied by its gain gc_j = g * NORM[m_j] as two half
// products, which the next stage rounds at the point that e and the gain's
// extra bits select. The key is the exact sum of the squares of the column's
// real parts, plus D2 of its modulation in MMSE mode, kept as a low and a high
// field so that no adder spans it. D2 enters the low field of the first
// antenna pair, and its carry reaches the high field in the last stage.
module bb_qr_scale
  import bb_pkg::*;
  import bb_qr_pkg::*;
(
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           in_valid,
    input  logic      [BB_STREAMS-1:0][BB_ANTENNAS-1:0][2*BB_SAMPLE_W-1:0] in_h,
    input  logic      [    BB_G_W-1:0]                                     in_g,
    input  logic      [BB_G_EXP_W-1:0]                                     in_g_exp,
    input  qr_meta_t                                                       in_meta,
    output logic                                                           out_valid,
    output qr_a_mat_t                                                      out_a,
    output qr_norm_t  [   QR_COLS-1:0]                                     out_norm,
    output logic      [   QR_COLS-1:0]                                     out_zero,
    output qr_meta_t                                                       out_meta
);

  localparam int unsigned GAIN_LO_W = BB_G_W / 2;
  localparam int unsigned GAIN_HI_W = BB_G_W - GAIN_LO_W;
  localparam int unsigned HALF_PROD_W = BB_SAMPLE_W + GAIN_HI_W + 1;

  typedef logic signed [BB_SAMPLE_W-1:0] sample_t;
  typedef logic signed [QR_PROD_W-1:0] prod_t;
  typedef logic signed [HALF_PROD_W-1:0] half_prod_t;
  typedef logic [QR_SQ_W-1:0] square_t;
  typedef logic [QR_QUAD_LO_W-1:0] quad_lo_t;
  typedef logic [QR_QUAD_HI_W-1:0] quad_hi_t;
  typedef logic signed [QR_A_HI_W-1:0] a_hi_t;
  typedef logic [QR_A_LO_W-1:0] a_lo_t;

  // partial products of a^2
  typedef struct packed {
    logic [2*QR_A_HI_W-2:0]   hh;  // a_hi^2 <= 2^(2 QR_A_HI_W - 2)
    logic signed [QR_A_W-1:0] hl;  // a_hi * a_lo
    logic [2*QR_A_LO_W-1:0]   ll;  // a_lo^2
  } partial_t;

  logic      [QR_SCALE_LAT:1]                                     valid_q;

  logic      [BB_STREAMS-1:0][BB_ANTENNAS-1:0][2*BB_SAMPLE_W-1:0] h1_q;
  logic      [BB_STREAMS-1:0][BB_ANTENNAS-1:0][2*BB_SAMPLE_W-1:0] h2_q;
  logic      [    BB_G_W-1:0]                                     g1_q;
  logic      [BB_G_EXP_W-1:0]                                     g_exp1_q;
  logic      [BB_G_EXP_W-1:0]                                     g_exp2_q;
  logic      [BB_G_EXP_W-1:0]                                     g_exp3_q;
  logic      [   QR_COLS-1:0][     BB_G_W-1:0]                    gc2_q;
  half_prod_t                                                     prod_lo3_q[QR_ANTENNAS][QR_COLS] [2];
  half_prod_t                                                     prod_hi3_q[QR_ANTENNAS][QR_COLS] [2];
  qr_a_mat_t                                                      a4_q;
  qr_a_mat_t                                                      a5_q;
  qr_a_mat_t                                                      a6_q;
  qr_a_mat_t                                                      a7_q;
  qr_a_mat_t                                                      a8_q;
  partial_t                                                       pp5_q     [QR_ANTENNAS][QR_COLS] [2];
  square_t                                                        sq6_q     [QR_ANTENNAS][QR_COLS] [2];
  logic      [   QR_COLS-1:0][    QR_D2_W-1:0]                    d2_6_q;
  quad_lo_t                                                       quad_lo7_q[QR_COLS][QR_QUADS];
  quad_hi_t                                                       quad_hi7_q[QR_COLS][QR_QUADS];
  qr_norm_t  [   QR_COLS-1:0]                                     norm8_q;
  logic      [   QR_COLS-1:0]                                     zero8_q;
  qr_meta_t  [QR_SCALE_LAT:1]                                     meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[QR_SCALE_LAT-1:1], in_valid};
    end
  end

  // request fields ride along
  always_ff @(posedge clk) begin
    if (in_valid) begin
      meta_q[1] <= in_meta;
    end
    for (int s = 2; s <= QR_SCALE_LAT; s++) begin
      if (valid_q[s-1]) meta_q[s] <= meta_q[s-1];
    end
  end

  // stage 1: input register, absent antennas cleared
  logic [QR_ANTENNAS-1:0] present;

  assign present = qr_present_antennas(in_meta.n_rx);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int j = 0; j < QR_COLS; j++) begin
        for (int i = 0; i < QR_ANTENNAS; i++) begin
          h1_q[j][i] <= present[i] ? in_h[j][i] : '0;
        end
      end
      g1_q     <= in_g;
      g_exp1_q <= in_g_exp;
    end
  end

  // stage 2: column gains
  logic [2*BB_G_W-1:0] gc_full[QR_COLS];
  logic [BB_G_W-1:0] gc[QR_COLS];

  always_comb begin
    for (int j = 0; j < QR_COLS; j++) begin
      int unsigned extra;
      extra = qr_gc_extra(meta_q[1].mods[j]);
      gc_full[j] = g1_q * bb_qam_norm(meta_q[1].mods[j]) + (2 * BB_G_W)'(1 << (15 - extra));
      gc[j] = BB_G_W'(gc_full[j] >> (BB_G_W - extra));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      h2_q     <= h1_q;
      g_exp2_q <= g_exp1_q;
      for (int j = 0; j < QR_COLS; j++) begin
        gc2_q[j] <= gc[j];
      end
    end
  end

  // stage 3: half products per real part
  half_prod_t prod_lo[QR_ANTENNAS][QR_COLS][2];
  half_prod_t prod_hi[QR_ANTENNAS][QR_COLS][2];

  always_comb begin
    for (int j = 0; j < QR_COLS; j++) begin
      logic signed [GAIN_LO_W:0] gain_lo;
      logic signed [GAIN_HI_W:0] gain_hi;
      gain_lo = {1'b0, gc2_q[j][GAIN_LO_W-1:0]};
      gain_hi = {1'b0, gc2_q[j][BB_G_W-1:GAIN_LO_W]};
      for (int i = 0; i < QR_ANTENNAS; i++) begin
        for (int part = 0; part < 2; part++) begin
          sample_t sample;
          sample = h2_q[j][i][part*BB_SAMPLE_W+:BB_SAMPLE_W];
          prod_lo[i][j][part] = sample * gain_lo;
          prod_hi[i][j][part] = sample * gain_hi;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      prod_lo3_q <= prod_lo;
      prod_hi3_q <= prod_hi;
      g_exp3_q   <= g_exp2_q;
    end
  end

  // stage 4: round at 13 + extra - e places and saturate
  // The half products and the rounding constant form one sum, so the exponent
  // only selects the constant and the shift.
  function automatic qr_a_word_t round_a(input half_prod_t low, input half_prod_t high,
                                         input int unsigned shift);
    prod_t total;
    total = (prod_t'(high) <<< GAIN_LO_W) + prod_t'(low) + (prod_t'(1) << (shift - 1));
    return qr_sat_a(40'(total >>> shift));
  endfunction

  qr_a_mat_t a_scaled;

  always_comb begin
    for (int j = 0; j < QR_COLS; j++) begin
      int unsigned shift;
      shift = QR_A_SHIFT + qr_gc_extra(meta_q[3].mods[j]) - int'(g_exp3_q);
      for (int i = 0; i < QR_ANTENNAS; i++) begin
        a_scaled[i][j].re = round_a(prod_lo3_q[i][j][0], prod_hi3_q[i][j][0], shift);
        a_scaled[i][j].im = round_a(prod_lo3_q[i][j][1], prod_hi3_q[i][j][1], shift);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) a4_q <= a_scaled;
  end

  // stage 5: partial products of the squares
  function automatic partial_t split_square(input qr_a_word_t value);
    partial_t                  result;
    a_hi_t                     high;
    a_lo_t                     low;
    logic signed [QR_A_LO_W:0] low_signed;
    high       = value[QR_A_W-1:QR_A_LO_W];
    low        = value[QR_A_LO_W-1:0];
    // The low half is widened through a variable, because Verilator 5.052
    // drops the pad bit of $signed({1'b0, low}) in this product.
    low_signed = {1'b0, low};
    result.hh  = high * high;
    result.hl  = high * low_signed;
    result.ll  = low * low;
    return result;
  endfunction

  partial_t partial[QR_ANTENNAS][QR_COLS][2];

  always_comb begin
    for (int i = 0; i < QR_ANTENNAS; i++) begin
      for (int j = 0; j < QR_COLS; j++) begin
        partial[i][j][0] = split_square(a4_q[i][j].re);
        partial[i][j][1] = split_square(a4_q[i][j].im);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      a5_q  <= a4_q;
      pp5_q <= partial;
    end
  end

  // stage 6: squares
  // The outer products do not overlap and are concatenated, so the one add
  // is of the mixed term, and the low QR_A_LO_W + 1 bits pass through.
  square_t square[QR_ANTENNAS][QR_COLS][2];

  always_comb begin
    for (int i = 0; i < QR_ANTENNAS; i++) begin
      for (int j = 0; j < QR_COLS; j++) begin
        for (int part = 0; part < 2; part++) begin
          partial_t pp;
          logic signed [QR_SQ_W-1:0] mixed;
          pp = pp5_q[i][j][part];
          mixed = QR_SQ_W'(pp.hl);
          square[i][j][part] = {pp.hh, pp.ll} + square_t'(mixed <<< (QR_A_LO_W + 1));
        end
      end
    end
  end

  // D2 of each column, zero in zero-forcing mode
  logic [QR_COLS-1:0][QR_D2_W-1:0] d2;

  always_comb begin
    for (int j = 0; j < QR_COLS; j++) begin
      d2[j] = meta_q[5].mmse ? qr_mmse_d2(meta_q[5].mods[j]) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      a6_q   <= a5_q;
      sq6_q  <= square;
      d2_6_q <= d2;
    end
  end

  // stage 7: sums over two antennas, low and high fields apart, D2 in quad 0
  quad_lo_t quad_lo[QR_COLS][QR_QUADS];
  quad_hi_t quad_hi[QR_COLS][QR_QUADS];

  always_comb begin
    for (int j = 0; j < QR_COLS; j++) begin
      for (int quad = 0; quad < QR_QUADS; quad++) begin
        quad_lo[j][quad] = (quad == 0) ? quad_lo_t'(d2_6_q[j]) : '0;
        quad_hi[j][quad] = '0;
        for (int i = 2 * quad; i < 2 * quad + 2 && i < QR_ANTENNAS; i++) begin
          for (int part = 0; part < 2; part++) begin
            quad_lo[j][quad] = quad_lo[j][quad] + quad_lo_t'(sq6_q[i][j][part][QR_SQ_LO_W-1:0]);
            quad_hi[j][quad] = quad_hi[j][quad]
                             + quad_hi_t'(sq6_q[i][j][part][QR_SQ_W-1:QR_SQ_LO_W]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      a7_q       <= a6_q;
      quad_lo7_q <= quad_lo;
      quad_hi7_q <= quad_hi;
    end
  end

  // stage 8: keys and zero columns
  // The carry of the low field is a few bits, so the high field is one sum
  // of the quads and that carry.
  localparam int unsigned LO_SUM_W = QR_QUAD_LO_W + $clog2(QR_QUADS);

  qr_norm_t [QR_COLS-1:0] norm;

  always_comb begin
    logic [LO_SUM_W-1:0] lo_sum;
    logic [QR_NORM_HI_W-1:0] hi_sum;
    for (int j = 0; j < QR_COLS; j++) begin
      lo_sum = '0;
      hi_sum = '0;
      for (int quad = 0; quad < QR_QUADS; quad++) begin
        lo_sum = lo_sum + LO_SUM_W'(quad_lo7_q[j][quad]);
        hi_sum = hi_sum + QR_NORM_HI_W'(quad_hi7_q[j][quad]);
      end
      norm[j].lo = lo_sum[QR_NORM_LO_W-1:0];
      norm[j].hi = hi_sum + QR_NORM_HI_W'(lo_sum[LO_SUM_W-1:QR_NORM_LO_W]);
    end
  end

  logic [QR_COLS-1:0] zero;

  always_comb begin
    for (int j = 0; j < QR_COLS; j++) begin
      zero[j] = 1'b1;
      for (int i = 0; i < QR_ANTENNAS; i++) begin
        zero[j] &= a7_q[i][j] == '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      a8_q    <= a7_q;
      norm8_q <= norm;
      zero8_q <= zero;
    end
  end

  assign out_valid = valid_q[QR_SCALE_LAT];
  assign out_a     = a8_q;
  assign out_norm  = norm8_q;
  assign out_zero  = zero8_q;
  assign out_meta  = meta_q[QR_SCALE_LAT];

`ifndef SYNTHESIS
  // the unit never takes matrices on consecutive cycles
  a_valid_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid);

  // a key never exceeds 2 QR_ANTENNAS squares of 2^(2 QR_A_W - 2) and D2
  for (genvar j = 0; j < QR_COLS; j++) begin : g_assert
    a_norm_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> 64'(norm8_q[j].hi) <= QR_NORM_HI_MAX);

    // a zero column has the key D2 alone
    logic [QR_D2_W-1:0] zero_key;

    assign zero_key = out_meta.mmse ? qr_mmse_d2(out_meta.mods[j]) : '0;

    a_zero_key :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_zero[j] |-> out_norm[j].hi == '0 && out_norm[j].lo == zero_key);
  end
`endif

endmodule
