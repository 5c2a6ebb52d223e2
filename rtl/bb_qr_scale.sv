// Column scaling and exact column norms.
//
// Each column is multiplied by its gain gc_j = g * NORM[m_j], and the product
// is rounded at a point that the exponent of g and the gain's own extra
// fraction bits move, then saturated to QR_A_W bits. The norm is the exact
// sum of eight squares. We keep every square as a low and a high field of
// about half its width and add the fields separately, so no adder of the
// norm spans the whole sum.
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
    output qr_meta_t                                                       out_meta
);

  typedef logic signed [BB_SAMPLE_W-1:0] sample_t;
  typedef logic signed [QR_PROD_W-1:0] prod_t;
  typedef logic [QR_SQ_W-1:0] square_t;
  typedef logic [QR_QUAD_LO_W-1:0] quad_lo_t;
  typedef logic [QR_QUAD_HI_W-1:0] quad_hi_t;

  logic      [QR_SCALE_LAT:1]                                     valid_q;

  logic      [BB_STREAMS-1:0][BB_ANTENNAS-1:0][2*BB_SAMPLE_W-1:0] h1_q;
  logic      [BB_STREAMS-1:0][BB_ANTENNAS-1:0][2*BB_SAMPLE_W-1:0] h2_q;
  logic      [    BB_G_W-1:0]                                     g1_q;
  logic      [BB_G_EXP_W-1:0]                                     g_exp1_q;
  logic      [BB_G_EXP_W-1:0]                                     g_exp2_q;
  logic      [BB_G_EXP_W-1:0]                                     g_exp3_q;
  logic      [   QR_COLS-1:0][     BB_G_W-1:0]                    gc2_q;
  prod_t                                                          prod3_q   [QR_ROWS][QR_COLS] [2];
  qr_a_mat_t                                                      a4_q;
  qr_a_mat_t                                                      a5_q;
  qr_a_mat_t                                                      a6_q;
  qr_a_mat_t                                                      a7_q;
  square_t                                                        sq5_q     [QR_ROWS][QR_COLS] [2];
  quad_lo_t                                                       quad_lo6_q[QR_COLS][      2];
  quad_hi_t                                                       quad_hi6_q[QR_COLS][      2];
  qr_norm_t  [   QR_COLS-1:0]                                     norm7_q;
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

  // stage 1: input register
  always_ff @(posedge clk) begin
    if (in_valid) begin
      h1_q     <= in_h;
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

  // stage 3: one product per real part
  prod_t prod[QR_ROWS][QR_COLS][2];

  always_comb begin
    for (int i = 0; i < QR_ROWS; i++) begin
      for (int j = 0; j < QR_COLS; j++) begin
        for (int part = 0; part < 2; part++) begin
          prod[i][j][part] = sample_t'(h2_q[j][i][part*BB_SAMPLE_W+:BB_SAMPLE_W]) *
              $signed({1'b0, gc2_q[j]});
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      prod3_q  <= prod;
      g_exp3_q <= g_exp2_q;
    end
  end

  // stage 4: round at 13 + extra - e places and saturate
  // We shift by all but the last place first and round on the narrower word,
  // so the exponent only selects the shift.
  localparam int unsigned SHIFTED_W = QR_PROD_W - (QR_A_SHIFT - (2 ** BB_G_EXP_W - 1)) + 1;

  function automatic qr_a_word_t round_a(input prod_t value, input int unsigned shift);
    logic signed [SHIFTED_W-1:0] shifted;
    logic signed [SHIFTED_W-1:0] rounded;
    shifted = SHIFTED_W'(value >>> (shift - 1));
    rounded = (shifted + SHIFTED_W'(1)) >>> 1;
    return qr_sat_a(40'(rounded));
  endfunction

  qr_a_mat_t a_scaled;

  always_comb begin
    for (int j = 0; j < QR_COLS; j++) begin
      int unsigned shift;
      shift = QR_A_SHIFT + qr_gc_extra(meta_q[3].mods[j]) - int'(g_exp3_q);
      for (int i = 0; i < QR_ROWS; i++) begin
        a_scaled[i][j].re = round_a(prod3_q[i][j][0], shift);
        a_scaled[i][j].im = round_a(prod3_q[i][j][1], shift);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) a4_q <= a_scaled;
  end

  // stage 5: squares
  logic signed [2*QR_A_W-1:0] square[QR_ROWS][QR_COLS][2];

  always_comb begin
    for (int i = 0; i < QR_ROWS; i++) begin
      for (int j = 0; j < QR_COLS; j++) begin
        square[i][j][0] = a4_q[i][j].re * a4_q[i][j].re;
        square[i][j][1] = a4_q[i][j].im * a4_q[i][j].im;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      a5_q <= a4_q;
      for (int i = 0; i < QR_ROWS; i++) begin
        for (int j = 0; j < QR_COLS; j++) begin
          for (int part = 0; part < 2; part++) begin
            sq5_q[i][j][part] <= square[i][j][part][QR_SQ_W-1:0];
          end
        end
      end
    end
  end

  // stage 6: sums over two antennas, low and high fields apart
  quad_lo_t quad_lo[QR_COLS][2];
  quad_hi_t quad_hi[QR_COLS][2];

  always_comb begin
    for (int j = 0; j < QR_COLS; j++) begin
      for (int half = 0; half < 2; half++) begin
        quad_lo[j][half] = '0;
        quad_hi[j][half] = '0;
        for (int i = 2 * half; i < 2 * half + 2; i++) begin
          for (int part = 0; part < 2; part++) begin
            quad_lo[j][half] = quad_lo[j][half] + quad_lo_t'(sq5_q[i][j][part][QR_SQ_LO_W-1:0]);
            quad_hi[j][half] = quad_hi[j][half]
                             + quad_hi_t'(sq5_q[i][j][part][QR_SQ_W-1:QR_SQ_LO_W]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      a6_q       <= a5_q;
      quad_lo6_q <= quad_lo;
      quad_hi6_q <= quad_hi;
    end
  end

  // stage 7: norms
  qr_norm_t [QR_COLS-1:0] norm;

  always_comb begin
    logic [QR_QUAD_LO_W:0] lo_sum;
    logic [QR_QUAD_HI_W:0] hi_sum;
    for (int j = 0; j < QR_COLS; j++) begin
      lo_sum     = (QR_QUAD_LO_W + 1)'(quad_lo6_q[j][0]) + (QR_QUAD_LO_W + 1)'(quad_lo6_q[j][1]);
      hi_sum     = (QR_QUAD_HI_W + 1)'(quad_hi6_q[j][0]) + (QR_QUAD_HI_W + 1)'(quad_hi6_q[j][1]);
      norm[j].lo = lo_sum[QR_NORM_LO_W-1:0];
      norm[j].hi = QR_NORM_HI_W'(hi_sum) + QR_NORM_HI_W'(lo_sum[QR_QUAD_LO_W:QR_NORM_LO_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      a7_q    <= a6_q;
      norm7_q <= norm;
    end
  end

  assign out_valid = valid_q[QR_SCALE_LAT];
  assign out_a     = a7_q;
  assign out_norm  = norm7_q;
  assign out_meta  = meta_q[QR_SCALE_LAT];

`ifndef SYNTHESIS
  // the unit never takes matrices on consecutive cycles
  a_valid_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid);

  // a norm never exceeds 8 * 2^(2 QR_A_W - 2)
  for (genvar j = 0; j < QR_COLS; j++) begin : g_assert
    a_norm_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> norm7_q[j].hi <= QR_NORM_HI_W'(QR_NORM_HI_MAX));
  end
`endif

endmodule
