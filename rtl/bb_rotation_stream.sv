// One sorted stream of the rotation
//
// Computes y~ = g * 2^e * Q^H y for one row of Q^H as its I and Q parts. The
// stream first takes its own copy of y and of its Q^H row. Each product of the
// row with y is formed as two halves on the high and low byte of the Q^H
// entry, and the next stage adds the four halves of each part of a complex
// product in one sum. The eight antennas are then summed in a tree of
// two-input adds, and the rounding constant rides on the last add. That stage
// also flags per part whether t saturates, and the next one picks z or a limit
// of t and multiplies it by g. A stream past N_s gives zeros.
module bb_rotation_stream #(
    parameter int unsigned ANT = bb_pkg::BB_ANTENNAS
) (
    input logic clk,

    input logic [ANT-1:0][2*bb_pkg::BB_QH_W-1:0]     qh,      // stage 0
    input logic [ANT-1:0][2*bb_pkg::BB_SAMPLE_W-1:0] y,       // stage 0
    input logic [bb_pkg::BB_G_W-1:0]                 g,       // stage 5
    input logic [bb_pkg::BB_G_EXP_W-1:0]             g_exp,   // stage 7
    input logic                                      active,  // stage 7

    output logic [1:0][bb_pkg::BB_RES_W-1:0] ytil  // part 1 = Q
);

  import bb_pkg::*;

  localparam int unsigned PROD_W = 2 * BB_SAMPLE_W;  // 32
  localparam int unsigned LOW_W = 8;  // low byte of a Q^H entry
  localparam int unsigned PART_W = PROD_W - LOW_W;  // one half product
  localparam int unsigned PAIR_W = PROD_W + 1;  // one antenna, one part
  localparam int unsigned HALF_W = PROD_W + 2;  // two antennas
  localparam int unsigned QUAD_W = PROD_W + 3;  // four antennas
  localparam int unsigned SUM_W = PROD_W + 4;  // eight antennas
  localparam int unsigned T_W = 16;
  localparam int unsigned TG_W = T_W + BB_G_W + 1;
  localparam int unsigned Z_SHIFT = 15;
  localparam int unsigned T_FRAC = 14;
  localparam int unsigned G_FRAC = 8;
  localparam int unsigned TG_SHIFT = T_FRAC + G_FRAC - BB_R_FRAC;  // at exponent 0

  typedef logic signed [BB_SAMPLE_W-1:0] sample_t;

  // stage 1: own copy of y and Q^H
  // In the top y comes from the channel memory's output register and fans out
  // to all four streams, 16 half products each, so every stream takes it into
  // a register of its own before any multiply. The copies have the same input,
  // so synthesis must keep them apart.
  (* keep *) logic [ANT-1:0][2*BB_SAMPLE_W-1:0] y_q;
  logic [ANT-1:0][2*BB_QH_W-1:0] qh_q;

  always_ff @(posedge clk) begin
    y_q  <= y;
    qh_q <= qh;
  end

  // stage 2: half products
  // Half 1 is the product of the signed high byte of Q^H, half 0 that of the
  // unsigned low byte.
  logic signed [ANT-1:0][1:0][PART_W-1:0] prod_rr_q;
  logic signed [ANT-1:0][1:0][PART_W-1:0] prod_ii_q;
  logic signed [ANT-1:0][1:0][PART_W-1:0] prod_ri_q;
  logic signed [ANT-1:0][1:0][PART_W-1:0] prod_ir_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < ANT; i++) begin
      logic signed [BB_QH_W-LOW_W-1:0] qh_re_high;
      logic signed [BB_QH_W-LOW_W-1:0] qh_im_high;
      logic signed [LOW_W:0]           qh_re_low;
      logic signed [LOW_W:0]           qh_im_low;
      sample_t                         y_re;
      sample_t                         y_im;
      qh_re_high = qh_q[i][BB_QH_W-1:LOW_W];
      qh_im_high = qh_q[i][2*BB_QH_W-1:BB_QH_W+LOW_W];
      qh_re_low  = {1'b0, qh_q[i][LOW_W-1:0]};
      qh_im_low  = {1'b0, qh_q[i][BB_QH_W+LOW_W-1:BB_QH_W]};
      y_re       = y_q[i][BB_SAMPLE_W-1:0];
      y_im       = y_q[i][2*BB_SAMPLE_W-1:BB_SAMPLE_W];
      prod_rr_q[i][1] <= qh_re_high * y_re;
      prod_rr_q[i][0] <= qh_re_low * y_re;
      prod_ii_q[i][1] <= qh_im_high * y_im;
      prod_ii_q[i][0] <= qh_im_low * y_im;
      prod_ri_q[i][1] <= qh_re_high * y_im;
      prod_ri_q[i][0] <= qh_re_low * y_im;
      prod_ir_q[i][1] <= qh_im_high * y_re;
      prod_ir_q[i][0] <= qh_im_low * y_re;
    end
  end

  // stage 3: complex product per antenna
  function automatic logic signed [PAIR_W-1:0] high_half(input logic [PART_W-1:0] half);
    high_half = PAIR_W'(signed'(half)) <<< LOW_W;
  endfunction

  function automatic logic signed [PAIR_W-1:0] low_half(input logic [PART_W-1:0] half);
    low_half = PAIR_W'(signed'(half));
  endfunction

  logic signed [ANT-1:0][PAIR_W-1:0] pair_re_q;
  logic signed [ANT-1:0][PAIR_W-1:0] pair_im_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < ANT; i++) begin
      pair_re_q[i] <= high_half(prod_rr_q[i][1]) + low_half(prod_rr_q[i][0])
                    - high_half(prod_ii_q[i][1]) - low_half(prod_ii_q[i][0]);
      pair_im_q[i] <= high_half(prod_ri_q[i][1]) + low_half(prod_ri_q[i][0])
                    + high_half(prod_ir_q[i][1]) + low_half(prod_ir_q[i][0]);
    end
  end

  // stage 4: antenna pairs
  logic signed [ANT/2-1:0][HALF_W-1:0] half_re_q;
  logic signed [ANT/2-1:0][HALF_W-1:0] half_im_q;

  always_ff @(posedge clk) begin
    for (int h = 0; h < ANT / 2; h++) begin
      half_re_q[h] <= HALF_W'(signed'(pair_re_q[2*h])) + HALF_W'(signed'(pair_re_q[2*h+1]));
      half_im_q[h] <= HALF_W'(signed'(pair_im_q[2*h])) + HALF_W'(signed'(pair_im_q[2*h+1]));
    end
  end

  // stage 5: antenna quads
  logic signed [1:0][QUAD_W-1:0] quad_re_q;
  logic signed [1:0][QUAD_W-1:0] quad_im_q;

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      quad_re_q[h] <= QUAD_W'(signed'(half_re_q[2*h])) + QUAD_W'(signed'(half_re_q[2*h+1]));
      quad_im_q[h] <= QUAD_W'(signed'(half_im_q[2*h])) + QUAD_W'(signed'(half_im_q[2*h+1]));
    end
  end

  // stage 6: z plus the rounding constant
  localparam logic signed [SUM_W-1:0] Z_ROUND = SUM_W'(1) <<< (Z_SHIFT - 1);
  localparam logic signed [SUM_W-1:0] Z_LIMIT = SUM_W'(1) <<< (Z_SHIFT + T_W - 1);

  logic signed [1:0][SUM_W-1:0] z_q;

  always_ff @(posedge clk) begin
    z_q[0] <= SUM_W'(signed'(quad_re_q[0])) + SUM_W'(signed'(quad_re_q[1])) + Z_ROUND;
    z_q[1] <= SUM_W'(signed'(quad_im_q[0])) + SUM_W'(signed'(quad_im_q[1])) + Z_ROUND;
  end

  // saturation flags of t
  // We compare the sums here rather than z_q in stage 7, because stage 6 has
  // time to spare and the multiply by g does not. With the rounding constant
  // already in z, t saturates when z is at least 2^30 or below -2^30.
  function automatic logic signed [SUM_W-1:0] z_sum(input logic [1:0][QUAD_W-1:0] quad);
    z_sum = SUM_W'(signed'(quad[0])) + SUM_W'(signed'(quad[1])) + Z_ROUND;
  endfunction

  logic [1:0] t_high_q;
  logic [1:0] t_low_q;

  always_ff @(posedge clk) begin
    t_high_q[0] <= z_sum(quad_re_q) >= Z_LIMIT;
    t_high_q[1] <= z_sum(quad_im_q) >= Z_LIMIT;
    t_low_q[0]  <= z_sum(quad_re_q) < -Z_LIMIT;
    t_low_q[1]  <= z_sum(quad_im_q) < -Z_LIMIT;
  end

  // own copy of g for each part
  // The one register of the side path fanned out to all eight multiplies by
  // g, so each multiply takes g from its own register. The copies have the
  // same input, so synthesis must keep them apart.
  (* keep *) logic [1:0][BB_G_W-1:0] g_q;

  always_ff @(posedge clk) begin
    g_q <= {2{g}};
  end

  // stage 7: t = sat16(round(z, 15)), then t * g
  logic signed [1:0][TG_W-1:0] tg_q;

  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      logic signed [T_W-1:0] t;
      if (t_high_q[part]) begin
        t = T_W'(2 ** (T_W - 1) - 1);
      end else if (t_low_q[part]) begin
        t = T_W'(-(2 ** (T_W - 1)));
      end else begin
        t = z_q[part][Z_SHIFT+T_W-1:Z_SHIFT];
      end
      tg_q[part] <= TG_W'(t) * TG_W'(signed'({1'b0, g_q[part]}));
    end
  end

  // stage 8: y~ = sat22(round(t * g, 12 - e)), zero past N_s
  // We shift by all but the last place first and round on the narrower word,
  // so the exponent only selects the shift and no adder spans the product.
  localparam int unsigned MIN_SHIFT = TG_SHIFT - (2 ** BB_G_EXP_W - 1);
  localparam int unsigned YS_W = TG_W - MIN_SHIFT + 1;

  function automatic logic signed [BB_RES_W-1:0] sat_y(input logic signed [YS_W-1:0] value);
    if (value > YS_W'(2 ** (BB_RES_W - 1) - 1)) begin
      sat_y = BB_RES_W'(2 ** (BB_RES_W - 1) - 1);
    end else if (value < -YS_W'(2 ** (BB_RES_W - 1))) begin
      sat_y = BB_RES_W'(-(2 ** (BB_RES_W - 1)));
    end else begin
      sat_y = BB_RES_W'(value);
    end
  endfunction

  logic [1:0][BB_RES_W-1:0] ytil_q;

  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      logic signed [YS_W-1:0] shifted;
      logic signed [YS_W-1:0] rounded;
      shifted = YS_W'($signed(tg_q[part]) >>> (TG_SHIFT - 1 - int'(g_exp)));
      rounded = (shifted + YS_W'(1)) >>> 1;
      if (active) begin
        ytil_q[part] <= sat_y(rounded);
      end else begin
        ytil_q[part] <= '0;
      end
    end
  end

  assign ytil = ytil_q;

  // the adder tree and the stage count are those of eight antennas
  if (ANT != 8) begin : g_bad_antennas
    $error("bb_rotation_stream: the tree sums 8 antennas, not %0d", ANT);
  end

endmodule
